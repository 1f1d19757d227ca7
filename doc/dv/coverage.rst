=====================
Coverage and mutants
=====================

Coverage
========

The top-level testbench and the unit testbenches are built with Verilator's
line coverage and cover-point coverage (``--coverage-line --coverage-user``),
and ``make test`` already runs them that way. Every run writes its own data
file (``build/tb_top/<test>.<seed>.dat``, ``build/unit/<tb>/coverage.dat``).
``make coverage`` merges these files with ``scripts/coverage.py`` and judges
the figures. It runs ``make test-units test-top`` first when there is no data
yet. The control file ``dv/coverage/coverage.vlt`` switches line coverage off
for everything under ``dv/``, so the testbench and the checkers add no points,
while the cover properties of the checkers still count.

We instrument the test build itself so that CI builds the top once. The cost
is measured below.

Figures
-------

Verilator gives every statement block a line point and every ``if``,
``else``, ``case`` item and ``?:`` arm a branch point. The script counts:

* a source line of ``rtl/`` as covered when any point whose span holds it was
  hit in any instance of its module,
* every point except plain blocks as a branch, covered when it was hit in any
  instance.

The figures are given per unit (the directory under ``rtl/``) and in total.
The total must reach 90 % for lines and for branches, and every cover point
must be hit. A figure under target, or a cover point never hit, fails the
check unless ``dv/tests/cases/known_failures.list`` names it as
``coverage:lines``, ``coverage:branches`` or ``coverage:<cover point>``.

A test that fails ends with ``$fatal`` and writes no data, so only passing
runs count toward the figures. The tests on the known-failures list add
nothing.

Exclusions
----------

``dv/coverage/exclude.tsv`` holds one exclusion a line: a file pattern, a
line or range (``*`` for the whole file) and the reason. A line without a
reason stops the script. The report lists exclusions that matched nothing.

==================================== ========== =====================================================
Pattern                              Lines      Reason
==================================== ========== =====================================================
``rtl/common/models/*``              all        simulation models of the SRAM macros, replaced by the
                                                PDK's macros in synthesis
==================================== ========== =====================================================

Results
-------

The last whole run with coverage was made on an earlier revision, after the
first integration of the branches. It gave 97.3 % of the lines and 95.2 % of
the branches of ``rtl/`` and hit 52 of 56 cover points. The four misses were
named on the known-failures list of that revision as ``c_reset_done``,
``c_raw`` and ``c_decode_synz_crc_fail``. ``c_reset_done`` is the label of
two cover points, one in ``mnf_rr_chk`` and one in ``mnf_seq_chk``, which
makes four:

=============================== ================= ============================== ==========================
Cover point                     Checker           Reason for the miss            Test meant to reach it
=============================== ================= ============================== ==========================
``c_reset_done``                ``mnf_rr_chk``    only ``channel_reset`` reset   ``dr12_reset_staging``
                                                  a channel, and it failed, so   (seed 712)
                                                  its run wrote no data
``c_reset_done``                ``mnf_seq_chk``   as above                       ``dr12_reset_staging``
                                                                                 (seed 712)
``c_raw``                       ``mnf_rr_chk``    no test had rr hand a          ``holes_param_page``
                                                  codeword to the DMA with its   (seed 705)
                                                  RAW flag set
``c_decode_synz_crc_fail``      ``mnf_top_cov``   no test built a codeword       ``holes_miscorrect``
                                                  whose errors form another      (seed 704)
                                                  codeword, so no decoder ended
                                                  with a zero syndrome and a
                                                  failing CRC
=============================== ================= ============================== ==========================

``holes_param_page`` and ``holes_miscorrect`` were added later, and
``dr12_reset_staging`` passes since, so the known-failures rows were
dropped. In this revision the three tests were run alone with
``make top-one-<test>:<seed>`` on the coverage build, and their data merged
with ``scripts/coverage.py``. All three passed and hit the four points:

=============================== ================= ======================= ==========
Cover point                     Checker           Test                    Hits
=============================== ================= ======================= ==========
``c_reset_done``                ``mnf_rr_chk``    dr12_reset_staging:712  3,796
``c_reset_done``                ``mnf_seq_chk``   dr12_reset_staging:712  19
``c_raw``                       ``mnf_rr_chk``    holes_param_page:705    8
``c_decode_synz_crc_fail``      ``mnf_top_cov``   holes_miscorrect:704    16
=============================== ================= ======================= ==========

The checkers now hold 59 cover properties, so the count of the next whole
run will be out of 59. A whole ``make coverage`` has not been run in this
revision, so there is no line or branch figure for it.

Mutants
=======

The mutants are one-line faults in ``dv/mutants/mutants.tsv``, drawn with
``python3 scripts/mutants.py draw --unit <unit> --count <n> --test
<name:seed>``. The script picks the lines with ``shuf`` from a fixed byte
stream, half of them from control logic where the unit has enough, and takes
each fault from a fixed list of operators. Each row names the line, its old
and new text and the test that must fail on it. Later draws only add rows,
and no row is taken out of the table any more, although the requirements
allow a row to leave when it does not build or its line is gone.

When a row's line is rewritten, we keep the fault and move it to the line
that now does the same job. Where the old row cannot be carried over, the
fault comes back as a new row under the next free id. Three rows left the
table in earlier revisions and have come back this way:

==== ===== ===== ===============================================================
Old  New   Unit  What was done
==== ===== ===== ===============================================================
M05  M42   rr    ``queue_in_ready && rst_n`` made ``||`` in the ``cwl_ready``
                 line. That line was rewritten when recovery reads got their
                 own queue, and the term now gates the host landing request
                 (``assign cwl_req = cwl_valid & {NCH{queue_in_ready &&
                 rst_n}}``), where M42 makes the same change.
M30  M43   xor   ``issue_phase_reg <= 1'b1`` made ``1'b0``, so an ACC word
                 never got its second read. Commit 7ee1479 replaced the two
                 phases with the source port, which reads the codeword in the
                 same cycle as the context. The fault is put on the line that
                 issues that read (``src_valid_reg <= 1'b1`` made ``1'b0``).
M32  M44   xor   ``if (|arm_hit[...]) arm_chan`` inverted. The drawn text
                 ``!|arm_hit`` does not parse, so the same inversion is
                 written ``!(|arm_hit[...])``.
==== ===== ===== ===============================================================

Two other rows were rewritten. M39 and M40 first named the saturation lines
of ``mnf_ms_dec``. When the lane arithmetic moved into ``mnf_ms_check`` and
``mnf_ms_update``, both rows were moved to the lines there that hold the
same lower-bound compare, with the same ``<`` made ``<=``. M41 is the rr row
on ``slot1_valid_reg`` that a parallel branch had numbered M37, renumbered
when the ms rows took M37 to M40. Several rows name a kill test other than
the one they were drawn with (M06, M20, M22, M29, M36, M42, M43, M44), which
changes no fault.

The table holds 41 rows, 23 of them in control logic. A survivor that a tool
proves equivalent (eqy, or Yosys's equiv passes) is marked ``equivalent`` in
its note, with the proof named. At most two rows may be ``waived`` on an
argument alone, and a row marked ``equivalent`` whose note names no tool's
proof counts as waived. No row is waived.

``make mutants`` runs every row of the table. A row keeps
its drawn line number. When the file has changed since the draw, the script
follows the line through ``git diff`` from the commit that added the row,
and takes the only exact match of the old text when there is no history. A
line that cannot be found this way is reported ``line not found`` and fails
the run.

Rows tested by a unit testbench (``tb_bf``, ``tb_enc``, ``tb_sched``,
``tb_ms``) share one copy of the tree per testbench, built the same way as
the top-level copy below, with the package in front of the unit's file list
and ``+mutant=N`` read by the testbench. Each testbench runs once clean with
``+mutant=0`` and must pass before its rows count. A unit row is killed when
its run exits with an error and prints ``FAIL``, ``%Error`` or ``%Fatal``.

Top-level rows
--------------

A top-level build costs far more, so all top-level rows share one build of
one copy. In that copy each mutated line holds both versions and a run-time
number picks one. For example, row M23 turns

.. code-block:: verilog

   if (nrd_req_valid && nrd_req_ready) begin

into

.. code-block:: verilog

   if (((mnf_mutant_pkg::active == 23) ? (nrd_req_valid || nrd_req_ready) : (nrd_req_valid && nrd_req_ready))) begin

``mnf_mutant_pkg`` (``dv/mutants/mnf_mutant_pkg.sv``) is put in front of the
copy's file list, and the copy's ``tb_top`` sets ``active`` from
``+mutant=N``. The copy is built without coverage, which nothing reads there
and which makes the C++ about a third larger. The script picks the smallest expression that holds the
change: the innermost parenthesized group, narrowed to the comma or semicolon
separated item, then to the right side of an assignment, and otherwise the
whole right side of the statement. The pick never takes the ``if`` of a
statement, so an ``else`` on the next line stays with it. A line the script
cannot split this way is reported ``no schema`` and fails the run, and
``python3 scripts/mutants.py show`` prints every row's schema line
beforehand.

Before the rows run, every test they name runs once with ``+mutant=0``. A
row counts only when that run passes, because a kill by a test that already
fails proves nothing. A row is killed when its test prints ``TEST <name>
FAIL`` (a scoreboard error or the cycle watchdog) or an assertion fires. A
pass is a survivor. A wall-clock time-out or a crash without either message
is no kill and fails the run.

Rows run ``JOBS`` at a time (``MUTANT_JOBS`` overrides it). The results go to
``build/mutants/results.tsv``.

Waived and equivalent rows are not simulated. Their result comes from the
note, once the script has found that their line is still there. At the end
the script prints how many rows were killed, proved equivalent, waived and
survived, in a line of the form

.. code-block:: text

   mutants: <n> rows, <k> killed, <e> equivalent, <w> waived, <s> survived

and names any row that could not run (``line not found``, ``no schema``,
``no build``, ``no baseline``, ``timeout`` or ``error``). It fails on a
survivor, on a row that could not run, on more than two waived rows in the
table, and on a table of fewer than 30 rows.

Results
-------

The table below is the last run of the whole table, on the revision before
M42 to M44 came back and before recovery codewords got their own landing
port. Every row of the nine units was killed there, except M03, M10, M11 and
M28, which eqy proves equivalent, and M39 and M40, which were waived then
and are proved equivalent since. The times are wall-clock times on the shared machine, with a load
average between 17 and 20, and a clean run of a test took 17 s
(``xor_stripe``) to 57 s (``read_preload``) there.

==== ===== ========================== ====== ==========================================================
Row  Unit  Test                       Time   Outcome
==== ===== ========================== ====== ==========================================================
M01  bf    tb_bf                      0 s    killed, ``a_dec_alone`` in ``mnf_bf_chk``
M02  bf    tb_bf                      0 s    killed, ``a_dec_write_owns`` in ``mnf_bf_chk``
M04  bf    tb_bf                      14 s   killed, the testbench's final check fails
M06  rr    axi_write_stall:601        10 s   killed, ``a_jobs_bounded`` in ``mnf_rr_chk``
M07  rr    read_preload:102           0 s    killed, ``a_reset_done_needs_request`` in ``mnf_rr_chk``
M08  q     program_read:103           2 s    killed, die model: PHY in NV-DDR3 while the die is in SDR
M09  q     program_read:103           2 s    killed, ``a_once`` in ``mnf_q_parts_prop_chk``
M12  sched tb_sched                   33 s   killed, mismatches in ``u1_suspend_resume``
M13  sched tb_sched                   0 s    killed, ``a_pick_interlock`` in ``mnf_sched_chk``
M14  sched tb_sched                   131 s  killed, watchdog
M15  sched tb_sched                   121 s  killed, watchdog with three commands left
M16  chan  program_read:103           111 s  killed, watchdog
M17  chan  program_read:103           1 s    killed, ``a_lock_pair`` in ``mnf_seq_chk``
M18  chan  program_read:103           112 s  killed, watchdog
M19  chan  program_read:103           1 s    killed, ``a_reset_quiet`` in ``mnf_top_chk``
M20  chan  chan_phase_unknown:235     138 s  killed, watchdog
M21  buf   program_read:103           200 s  killed, watchdog
M22  buf   rec_ladder:401             320 s  killed, watchdog at 335,288 cycles
M23  buf   program_read:103           20 s   killed, scoreboard: bad codewords on the die
M24  buf   program_read:103           25 s   killed, AXI model protocol error
M25  buf   program_read:103           222 s  killed, watchdog
M26  enc   tb_enc                     0 s    killed, ``a_solve_rows_cleared`` in ``mnf_enc_chk``
M27  enc   tb_enc                     0 s    killed, testbench watchdog
M29  xor   xor_stripe:1               174 s  killed, watchdog
M31  xor   xor_stripe:1               6 s    killed, ``a_pending_matches`` in ``mnf_xor_chk``
M33  xor   xor_stripe:1               64 s   killed, XOR_CTX_FREE wrong after the parity page
M34  xor   xor_stripe:1               38 s   killed, scoreboard: parity page differs on the die
M35  xor   xor_stripe:1               8 s    killed, ``a_jobs_bounded`` in ``mnf_xor_chk``
M36  xor   xor_ctx_release:602        48 s   killed, the context read free before the parity data
M37  ms    tb_ms                      5 s    killed, testbench watchdog
M38  ms    tb_ms                      18 s   killed, ``a_req_hold`` in ``mnf_ms_chk``
M41  rr    read_preload:102           8 s    killed, ``a_contexts_match_decoders`` in ``mnf_rr_chk``
==== ===== ========================== ====== ==========================================================

M41 never sets ``slot1_valid_reg``, so a job that rr assigns to the second
BF decoder is never offered to it. ``read_preload`` decodes enough
codewords at once to use both decoders, and ``a_contexts_match_decoders``
in ``mnf_rr_chk`` finds rr's count of jobs on the decoders out of step with
the decoders themselves. The same test with no mutant passes, so rr's rows
now run in CI.

On this revision we ran the three rows that came back and the rr rows on
the rewritten landing intake, on one schemata build (``python3
scripts/mutants.py run --only M06 M07 M41 M42 M43 M44 --jobs 2 --build-jobs
2``). The build took 1,935 s at a load average of about 17, and the clean
runs of the four tests passed in 66 s to 132 s. The unit rows were run
too (``python3 scripts/mutants.py run --units bf enc sched ms --jobs 2
--build-jobs 2``, 13 min), and M01, M02, M04, M12 to M15, M26, M27, M37 and
M38 were killed as in the table above, with M03, M28, M39 and M40 taken as
equivalent from their notes. The other top-level rows (M08 to M11, M16 to
M25, M29, M31 and M33 to M36) were not run in that step.

A whole ``.ci/run`` of the merged revision then ran every row of the table
in ``make mutants`` (1,593 s, with a top-level schemata build of 1,122 s and
unit copies of 164 s to 488 s). It printed 41 rows, 35 killed, 6 equivalent,
0 waived and 0 survived, with every top-level row killed by the test the
table names.

==== ===== ========================== ====== ==========================================================
Row  Unit  Test                       Time   Outcome
==== ===== ========================== ====== ==========================================================
M06  rr    axi_write_stall:601        19 s   killed, ``a_jobs_bounded`` in ``mnf_rr_chk``
M07  rr    read_preload:102           1 s    killed, ``a_reset_done_needs_request`` in ``mnf_rr_chk``
M41  rr    read_preload:102           15 s   killed, ``a_contexts_match_decoders`` in ``mnf_rr_chk``
M42  rr    axi_write_stall:601        24 s   killed, ``a_jobs_bounded`` in ``mnf_rr_chk``
M43  xor   xor_stripe:1               20 s   killed, ``a_src_with_acc`` in ``mnf_xor_chk``
M44  xor   xor_ctx_release:602        88 s   killed, watchdog after 134,400 cycles
==== ===== ========================== ====== ==========================================================

The rows that came back are killed as follows:

* M42 lets a host codeword land while rr's host queue is full. The queue
  does not take it, but the channel sees it accepted, so it is lost.
  ``axi_write_stall`` fills the queue while ``WREADY`` is held low, and
  ``a_jobs_bounded`` finds more host codewords open than rr can hold. M06
  fails the same assertion in the same cycle, because both let the first
  codeword that the channel offers after rr is full land.
* M43 never issues the source read of an ACC word, so the combined write
  waits for a source word that never comes. ``a_src_with_acc`` in
  ``mnf_xor_chk`` fires at the first ACC word of ``xor_stripe``.
* M44 points ``arm_chan`` at the last channel that holds none of the parity
  page's units, so the context waits for units to be freed on the wrong
  channel and never reads free. ``xor_ctx_release`` polls
  ``XOR_CTX_FREE`` until the cycle watchdog stops it.

The rows that survived earlier revisions are killed by tests that reach
their lines:

* M06 (``mnf_rr``, output space taken as ``dmo_in_ready || prt_in_ready``)
  matters only when one of the two output queues is full and the other is
  not. ``axi_write_stall`` posts 32 reads over 32 LUNs and, 40 beats into
  the first page's DMA, holds ``WREADY`` low for 40,000 cycles while the
  reads keep landing and decoding. The DMA-out queue fills while the parts
  queue is empty. With the mutant a decode result is taken while the DMA-out
  queue is full, and ``a_jobs_bounded`` in ``mnf_rr_chk`` finds the job
  count out of bounds.
* M22 (``mnf_buf``, the reset of ``dmo_in_valid_reg`` and
  ``wfree_valid_reg`` inverted) holds both registers at zero in operation.
  buf then never reports a recovery slot free after its codeword has gone
  to the host, so every recovery context that passes stays in its DMA
  state. ``rec_ladder`` recovers more codewords than there are contexts and
  hangs once all four are held.
* M36 (``mnf_xor``, the parity page's units dropped from the release match)
  releases a context two cycles after its COPY is accepted.
  ``xor_ctx_release`` polls ``XOR_CTX_FREE`` until the context reads free
  and checks against the die trace that this did not happen before the
  start of the parity page's last data-in burst. The unit is freed when seq
  has handed its last word to the PHY, so the test checks against the start
  of the burst and not its end.
* M29 (``issue_busy_reg`` never set) survives ``program_read``, which has no
  stripe members, so no ACC or COPY job is issued. ``xor_stripe`` exercises
  the issue path and kills it.

M39 and M40 turn ``<`` into ``<=`` at the lower saturation bound of the
check-node lanes (``mnf_ms_check``) and of the posterior update
(``mnf_ms_update``). They are equivalent, because a value of exactly -127
saturates to -127 either way. Proofs on the whole of ``mnf_ms_dec`` never
finished, with eqy partitions or with Yosys's equiv passes, because the
module holds every lane and its memories (about 200,000 cells). Once the
lane arithmetic moved into its own modules, ``dv/mutants/eqy/M39.ys`` and
``M40.ys`` prove each on its small module with ``equiv_make``,
``equiv_simple`` and ``equiv_induct``, and ``equiv_status -assert`` finds no
unproven cell (``make mutants-eqy EQY_ROWS="M39 M40"``: 333 s and 34 s on
the loaded machine). Both rows are now marked ``equivalent``, and the table
has no waived row.

The other survivors are proved equivalent:

* M10 (``mnf_q_fetch``, ``>`` made ``>=`` in the credit update) is
  equivalent, because both arms give zero when the credit equals the pick.
  ``python3 scripts/mutants.py prove M10`` proves it with eqy on
  ``mnf_q_fetch`` (all 2,348 partitions, sat, with the case ROM mapped to
  logic), and its note says so.
* M11 (``mnf_q_regs``, one more pass of a loop over the rings) is proved
  equivalent the same way (1,492 partitions). Both netlists carry the same
  640 undriven read-mux bits of ``rr_level_reg`` and ``rr_soft_reg`` after
  ``memory_map``, which eqy warns about. We take the proof as sound because
  the two sides match bit for bit there, but it rests on that.
* M03 (``mnf_bf_load``) and M28 (``mnf_enc_acc``), an extra pass of a loop
  past the end of a vector, are proved by ``make mutants-eqy``.

These four proofs were made in earlier revisions and not run again in this
one. ``make mutants`` does not run them, because the proofs of M03 and M28
alone take about 18 minutes with two jobs. ``make mutants-eqy`` runs them.

CI and its time
---------------

CI runs ``make mutants``, which takes every row of the table.
``dv/mutants/enabled.list`` names the units that have joined CI, each in
the landing where its own tests first passed, and all nine are on it. A row
of a unit that is not on the list is reported ``not enabled`` and fails the
run, so a unit cannot drop out of the counts unseen.

The schemata build took 791 s: 284 s in Verilator and 507 s for the C++
compile and link with two jobs. The 63 minutes of the revision before were
spent mostly on one file (see ``ci.rst``) and on the coverage code, which
the copy now leaves out. The unit rows now take one schemata
copy per testbench. With ``JOBS=2`` on the loaded machine the ``tb_enc``
copy built in 317 s, its clean run took 8 s, and M26 and M27 were killed
within a second each (``a_solve_rows_cleared`` in ``mnf_enc_chk`` and the
testbench's encoder watchdog), 329 s in all.

We ran the table in two parts, one after the other, to keep the load on the
shared machine down. The unit rows (``python3 scripts/mutants.py run
--units bf enc sched ms --jobs 2 --build-jobs 1``) took 15 min 1 s, with two
copies at a time. The top-level rows (``--units rr chan q buf xor --jobs 3
--build-jobs 2``), that is the schemata build, seven clean runs and 21
rows, took 23 min 50 s. ``make mutants`` starts both parts together and
runs ``JOBS`` simulations at a time, and a whole ``make mutants`` on an idle
machine has not been timed.

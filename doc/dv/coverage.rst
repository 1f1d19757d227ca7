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

Only the unit testbenches ``tb_bf`` and ``tb_enc`` have been run with
coverage so far (``make test-units``). Their merged figures, which cover
only the files those two testbenches contain, are:

========= ==================== ====================
Unit      Lines                Branches
========= ==================== ====================
bf        308 of 308, 100 %    169 of 170, 99.4 %
enc       243 of 246, 98.8 %   104 of 105, 99.0 %
common    14 of 34, 41.2 %     17 of 19, 89.5 %
total     565 of 588, 96.1 %   290 of 294, 98.6 %
========= ==================== ====================

All six cover points of ``mnf_bf_chk`` and ``mnf_enc_chk`` were hit. The
top-level tests have not yet run with coverage, so there is no figure for
the whole of ``rtl/`` and no result for the cover points of
``mnf_top_cov``. Neither is on the known-failures list.

The cost of the instrumentation was measured on ``tb_enc``, one run with
coverage and one without, side by side: 1.87 s and 1.86 s of user time
(16.2 s and 14.9 s of wall time on a loaded machine). The top-level
slow-down has not been measured. The test build with coverage would need
a second top-level build to compare against, and that build did not fit.

Mutants
=======

The mutants are one-line faults in ``dv/mutants/mutants.tsv``, drawn with
``python3 scripts/mutants.py draw --unit <unit> --count <n> --test
<name:seed>``. The script picks the lines with ``shuf`` from a fixed byte
stream, half of them from control logic where the unit has enough, and takes
each fault from a fixed list of operators. Each row names the line, its old
and new text and the test that must fail on it. Later draws only add rows.
A row leaves the table only when its mutant does not build or its line is
gone. These rows have left:

==== ===== ================================================================
Row  Unit  Reason
==== ===== ================================================================
M05  rr    line gone, ``cwl_ready`` is now the grant masked by the request
M30  xor   line gone, the two-phase ACC issue (``issue_phase_reg``) was
           replaced by the source port
M32  xor   does not build, ``!|arm_hit[...]`` puts a logical not directly in
           front of a reduction operator, which Verilog does not allow
==== ===== ================================================================

That leaves 38 live rows, 21 of them in control logic. A survivor that eqy
proves equivalent is marked ``equivalent`` in its note, with the proof named.
At most two rows may be ``waived`` on an argument alone, and M39 and M40
are.

``make mutants`` runs the rows of the units in ``dv/mutants/enabled.list``.
A row keeps its drawn line number. When the file has changed since the draw,
the script follows the line through ``git diff`` from the commit that added
the row, and takes the only exact match of the old text when there is no
history. A line that cannot be found this way is reported ``line not
found`` and fails the run until the row leaves the table.

Rows tested by a unit testbench (``tb_bf``, ``tb_enc``, ``tb_sched``,
``tb_ms``) build one copy of the tree each, with the mutated line as drawn.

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
``+mutant=N``. The script picks the smallest expression that holds the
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

Results
-------

In this revision the top-level rows of buf, rr and xor were run on one
schemata build of the tree, which also holds the q and chan rows, and the
``tb_ms`` rows on their own copies. The q and chan rows were not run again,
so their outcomes below are those of the previous revision. The bf, enc and
sched rows were not run in this revision either.

The schemata build took 3,804 s (63 minutes) with two jobs, on a machine
whose load average stood at about 25, and 1,734 s of user time. The build
goes through ccache, and how many of its objects came from the cache was not
measured. A clean run of a test took 44 s (``xor_ctx_release``) to 180 s
(``read_preload``), and a killed row took 2 s (an assertion in the first
cycles) to 325 s (the watchdog).

A hang is stopped by the cycle watchdog at four times the clean run's cycle
count (at least 100,000 cycles), passed as ``+max_cycles``. The test's own
budget (1,500,000 cycles for ``program_read``) would outlast the wall-clock
limit at the speed of a loaded machine, and a wall-clock time-out is no kill.

==== ===== ========================== ====== ==========================================================
Row  Unit  Test                       Time   Outcome
==== ===== ========================== ====== ==========================================================
M06  rr    axi_write_stall:601        36 s   killed, ``a_jobs_bounded`` in ``mnf_rr_chk``
M07  rr    read_preload:102           2 s    killed, ``a_reset_done_needs_request`` in ``mnf_rr_chk``
M41  rr    read_preload:102                  not run, see below
M08  q     program_read:103                  killed in the previous revision, die model: PHY in
                                             NV-DDR3 while the die is in SDR
M09  q     program_read:103                  killed in the previous revision, ``a_once`` in
                                             ``mnf_q_parts_prop_chk``
M10  q                                       equivalent, proved by eqy
M11  q                                       equivalent, proved by eqy
M16  chan  program_read:103                  killed in the previous revision, watchdog
M17  chan  program_read:103                  killed in the previous revision, ``a_lock_pair`` in
                                             ``mnf_seq_chk``
M18  chan  program_read:103                  killed in the previous revision, watchdog
M19  chan  program_read:103                  killed in the previous revision, ``a_reset_quiet`` in
                                             ``mnf_top_chk``
M20  chan  chan_phase_unknown:235            killed in the previous revision, watchdog
M21  buf   program_read:103           325 s  killed, watchdog
M22  buf   rec_ladder:401             237 s  killed, watchdog at 334,888 cycles
M23  buf   program_read:103           36 s   killed, scoreboard: bad codewords on the die
M24  buf   program_read:103           55 s   killed, AXI model: early WLAST
M25  buf   program_read:103           281 s  killed, watchdog
M29  xor   xor_stripe:1               168 s  killed, watchdog (it survives ``program_read``, 59 s)
M31  xor   xor_stripe:1               7 s    killed, ``a_pending_matches`` in ``mnf_xor_chk``
M33  xor   xor_stripe:1               67 s   killed, XOR_CTX_FREE wrong after the parity page
M34  xor   xor_stripe:1               62 s   killed, scoreboard: parity page differs on the die
M35  xor   xor_stripe:1               9 s    killed, ``a_jobs_bounded`` in ``mnf_xor_chk``
M36  xor   xor_ctx_release:602        68 s   killed, the context read free before the parity data
==== ===== ========================== ====== ==========================================================

The three rows that survived the last revision are killed now.

* M06 (``mnf_rr``, output space taken as ``dmo_in_ready || prt_in_ready``)
  matters only when one of the two output queues is full and the other is
  not. ``axi_write_stall`` posts 32 reads over 32 LUNs and, 40 beats into
  the first page's DMA, holds ``WREADY`` low for 40,000 cycles while the
  reads keep landing and decoding. The DMA-out queue fills while the parts
  queue is empty. With the mutant a decode result is taken while the DMA-out
  queue is full, and ``a_jobs_bounded`` in ``mnf_rr_chk`` finds the job
  count out of bounds. In the clean run the block waited on AXI for 39,999 of the
  40,000 held cycles, and the test checks that it waited for at least half.
* M22 (``mnf_buf``, the reset of ``dmo_in_valid_reg`` and
  ``wfree_valid_reg`` inverted) holds both registers at zero in operation.
  buf then never reports a recovery slot free after its codeword has gone
  to the host, so every recovery context that passes stays in its DMA
  state. ``rec_ladder`` recovers more codewords than there are contexts and
  hangs once all four are held. We read this from the RTL and did not trace
  the run. The tests tried before never wait for a context held this way.
* M36 (``mnf_xor``, the parity page's units dropped from the release match)
  releases a context two cycles after its COPY is accepted.
  ``xor_ctx_release`` opens a stripe, posts its PROG_PARITY and polls
  ``XOR_CTX_FREE`` until the context reads free. It then takes the start of
  the parity page's last data-in burst from the die trace and checks that
  the context did not read free before it. In the clean run the context read
  free at 66,195 ns, and the page's one data burst ran from 54,621 ns to
  66,209 ns. With M36 it read free at 51,475 ns. Note that in the clean run
  the bit reads 1 about 14 ns (5.5 cycles) before the die has taken the last
  byte. The unit is freed when seq has handed its last word to the PHY, so
  we check against the start of the burst and not its end.

M29 (``issue_busy_reg`` never set) survived ``program_read``, which has no
stripe members, so no ACC or COPY job is issued. The table now names
``xor_stripe``, which exercises the issue path and kills it.

M41 (``slot1_valid_reg`` never set) was not run. The script refused a
schema for a single-line ``if`` with an ``else`` on the next line, so the
row was left out of the build. The pick replaces only the assigned
expression, so the script now accepts such a line, and slang reads the
whole top with all 21 top-level schemata applied, M41 included. No
Verilator build with it has been made yet.

The ms rows M37 and M38 are killed by ``tb_ms`` in 4 s and 25 s. M39 and
M40 turn ``<`` into ``<=`` at the lower saturation bound of the check-node
update (``mnf_ms_dec``) and are equivalent, because a value of exactly -127
saturates to -127 either way. Both are waived on that argument, the only
two waivers in the table. Their eqy proofs on the whole of ``mnf_ms_dec``
(3,864 partitions, most of them one lane of a register) have not finished.
A run with sat on every partition was stopped after 33 minutes, with sat
stuck for 17 minutes on ``cur_old_reg`` and ``done_index_reg``, whose
partitions hold every lane (1.3 million variables in the induction step).
A run with abc on every partition was stopped after 40 minutes, with 29
partitions proved. ``dv/mutants/eqy/M39.eqy`` and ``M40.eqy`` now send
only the 26 whole-register partitions to abc and the rest to sat. A run of
M39 with that split was stopped after 34 minutes, with 187 partitions
proved (10 of them whole-register ones, at up to five minutes each) and the
lanes of ``r3_q_reg``, which hold the mutated comparison, not yet reached.
No partition failed in any run. At that pace the lane partitions alone
would take several hours on the shared machine.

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
one.

CI and its time
---------------

``dv/mutants/enabled.list`` names the units whose rows run in CI: bf, enc,
sched, chan and q from before, and now buf and xor, whose rows are all
killed, and ms, whose rows are killed or waived. rr stays out until M41 has
been run.

The ``tb_ms`` rows took 17 minutes 49 seconds, nearly all of it in the two
copies' builds, made one after the other with one job each. A full ``make
mutants`` was not run in this revision, so its time is not measured. The
top-level share alone took 63 minutes for the schemata build and then, for
example, 5.5 minutes for the three former survivors with three runs at a
time, on the loaded machine. That is more than CI's half-hour aim for all
its targets together, and the README lists it.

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
<name:seed>``. Each row names the line, its old and new text and the test
that must fail on it. A row is never removed. A row whose line no longer
exists is marked ``gone`` and one whose mutant does not compile is marked
``does not build``, each with the reason in its note. A survivor that eqy
proves equivalent (``python3 scripts/mutants.py prove <row>``) is marked
``equivalent``. At most two rows may be ``waived`` on an argument alone, and
M03 and M28 already are.

``make mutants`` runs the rows of the units in ``dv/mutants/enabled.list``.
A row keeps its drawn line number. When the file has changed since the draw,
the script follows the line through ``git diff`` from the commit that added
the row, and takes the only exact match of the old text when there is no
history. A line that cannot be found this way is reported ``line not
found`` and fails the run until the table marks the row ``gone``.

Rows tested by a unit testbench (``tb_bf``, ``tb_enc``, ``tb_sched``) build one
copy of the tree each, with the mutated line as drawn.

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
whole right side of the statement. A line it cannot split this way, or a
single-line ``if`` followed by an ``else``, is reported ``no schema`` and
fails the run. None of the present rows needs that.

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

The top-level rows of q, buf, chan, rr and xor were run on one schemata
build, with the tests three at a time. Under the load of the shared machine
the build took 43 minutes with two jobs (``-j 2``), most of it in the C++
compile. A clean ``program_read`` ran in 73 to 122 s and a clean
``read_preload`` in 114 s, and a killed row took from 2 s (an assertion
in the first cycles) to about 10 minutes (the watchdog). The alternative,
one top-level build per row, would have cost about that build time for each
of the 22 rows.

A hang is stopped by the cycle watchdog at four times the clean run's cycle
count (at least 100,000 cycles), passed as ``+max_cycles``. The test's own
budget (1,500,000 cycles for ``program_read``) would outlast the wall-clock
limit at the speed of a loaded machine, and a wall-clock time-out is no kill.

==== ===== ========================== ==========================================================
Row  Unit  Test                       Outcome
==== ===== ========================== ==========================================================
M05  rr                               gone, no line holds the drawn text
M06  rr    read_preload:102           survived
M07  rr    read_preload:102           killed, ``a_reset_done_needs_request`` in ``mnf_rr_chk``
M08  q     program_read:103           killed, die model: PHY in NV-DDR3 while the die is in SDR
M09  q     program_read:103           killed, ``a_once`` in ``mnf_q_parts_prop_chk``
M10  q     program_read:103           survived, proved equivalent by eqy
M11  q     program_read:103           survived, proved equivalent by eqy
M16  chan  program_read:103           killed, watchdog
M17  chan  program_read:103           killed, ``a_lock_pair`` in ``mnf_seq_chk``
M18  chan  program_read:103           killed, watchdog
M19  chan  program_read:103           killed, ``a_reset_quiet`` in ``mnf_top_chk``
M20  chan  chan_phase_unknown:235     killed, watchdog (it survives ``program_read``)
M21  buf   program_read:103           killed, watchdog
M22  buf   program_read:103           survived
M23  buf   program_read:103           killed, scoreboard: wrong codewords on the die
M24  buf   program_read:103           killed, AXI model: early WLAST
M25  buf   program_read:103           killed, watchdog
M29  xor   xor_stripe:1               not judged, the test fails without a mutant
M30  xor                              gone, the line no longer exists
M31  xor   xor_stripe:1               not judged
M32  xor                              does not build (``!|`` is illegal)
M33  xor   xor_stripe:1               not judged
M34  xor   xor_stripe:1               not judged
M35  xor   xor_stripe:1               not judged
M36  xor   xor_stripe:1               not judged
==== ===== ========================== ==========================================================

M20 was run against ``chan_phase_unknown``, the test written for it, and the
table now names that test. With every chan row killed, chan joins bf, enc
and sched in ``enabled.list``. In CI that adds one schemata build of the
top. It carries the same coverage flags as the test build so that ccache can
reuse the objects of the modules it does not change, but that reuse has not
been measured.

The survivors are:

* M06 (``mnf_rr``, output space taken as ``dmo_in_ready || prt_in_ready``)
  also survives ``axi_errors``, ``ecc_rber_1e3`` (seed 301) and
  ``ecc_rber_2e3`` (seed 311). It can only matter when one of the two
  output queues is full and the other is not, so a test must fill the DMA
  queue while parts still flow, for example many failing codewords with the
  AXI write channel held off.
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
* M22 (``mnf_buf``, a reset condition inverted) survives ``program_read``,
  ``axi_errors``, ``ecc_rber_1e3`` (seed 301) and ``chan_global_reset_ddr``. The registers it holds in
  reset during traffic are not observed by these tests. We have not traced which test would see them.

With M10 and M11 proved and M08 and M09 killed, q joins ``enabled.list``
as well. buf and rr stay out of CI until M06 and M22 are killed or proved. The
xor rows wait for ``xor_stripe`` to pass, because a test that already fails
cannot kill a mutant.

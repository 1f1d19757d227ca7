========================
Continuous integration
========================

CI runs ``.ci/run`` on a clean checkout. The script installs the Debian
packages the checks need when they are missing (zlib, make, gcc, g++ and
ccache) and NumPy, stops when Verilator, slang, Yosys, SymbiYosys, ccache or
Python is not on the path, and then runs the make targets of the README's
test command with ``JOBS`` set to the number of cores. Every target writes
its output to ``build/ci/<target>.log``, which is printed whole when the
target ends, followed by its time and exit status. The run ends with one
line per target and fails if any target failed or never ran.

Running the checks side by side
===============================

Most of CI's time goes into two top-level Verilator builds, the one of
``make test-top`` and the schemata copy of ``make mutants``, and into the
top-level runs. Each build spends its first four to five minutes in
Verilator's front end, which uses one core, and lint is two single-core
Verilator runs of about four minutes. The targets are therefore run as three
chains side by side:

============ ============================================================
Chain        Targets, in order
============ ============================================================
1            ``lint``, ``elab``, ``formal``
2            ``test-tables``, ``test-regs``, ``test-models``,
             ``test-units``, then ``test-top`` and ``coverage``
3            ``mutants``, started when ``test-units`` has ended
============ ============================================================

The four ``test-*`` targets are the parts of ``make test``. ``mutants``
waits for the unit testbenches because its unit copies take the objects of
every unchanged file from the compiler cache (``build/ccache``) that those
builds filled. Every target runs even when an earlier one in its chain has
failed, since none of them reads another's results except ``coverage``,
which reads the data of ``test-units`` and ``test-top``.

The top-level build
===================

The testbench is verilated and then compiled with the generated makefile,
and the build log (``build/tb_top/build.log``) ends with the time of each
step. Verilator inlines every task of ``tb_top`` into the coroutine of its
initial block, which holds all the tests, and it cannot split a coroutine
across files. That function alone is a 6 MB file of 75,000 lines. gcc needs
more than a quarter of an hour of one core for it at ``-O1``, and the
whole build waited for it. The Makefile now compiles every generated file
over 4 MB (``TB_HUGE_BYTES``) at ``-O0``, which took 113 s for this file
alone, and the build log names the files it picked. The file is compiled
without the precompiled header, because a header built at ``-O1`` is refused
at ``-O0``. The rest of the model keeps ``-O1``.

The longest top-level runs start first (``TOP_LONG`` in the Makefile, taken
from the wall-clock times of a whole run), so that no long run is left
alone at the end. The order changes no result.

Measured times
==============

These figures were taken on the shared machine while other builds and
runs were going on, at load averages of 7 to 20, so they are upper bounds.
A whole ``.ci/run`` has not been timed in this revision, and its figure on
an idle machine is still to be measured.

================================== ================ =========================================
Step                               Time             Make target
================================== ================ =========================================
Lint, the three runs side by side  251 s            ``make lint``
Elaboration                        293 s            ``make elab``
Formal proofs, 16 runs             130 s            ``make formal``
Top-level front end                282 s            ``make build/tb_top/Vtb_top``
Test coroutine file at ``-O0``     113 s, 1.9 GB    ``make build/tb_top/Vtb_top``
Test coroutine file at ``-O1``     over 16 min      ``make build/tb_top/Vtb_top`` before
                                                    this revision
Schemata copy, two jobs            791 s            ``make mutants``
Unit mutant rows, two at a time    15 min 1 s       ``make mutants``
Top-level mutant rows, three runs  23 min 50 s      ``make mutants``
at a time, with the build
================================== ================ =========================================

The cost of the two build choices on the runs was measured with
``program_read`` (seed 103), two runs side by side so that both saw the
same load. With the test coroutine at ``-O0`` a run needed 30.3 s of CPU
time against 28.9 s with the whole model at ``-O1``, about 5 % more. A run
with coverage needed 14.1 s against 10.0 s without it, so the coverage
instrumentation of ``make test`` costs about 40 % of the run time, which is
why the mutant copy leaves it out.

A check that cannot run
=======================

Every target fails when its tool is missing, when it crashes and when its
report is missing or cannot be read:

================== ======================================================
Target             Fails when
================== ======================================================
``lint``           Verilator or slang is missing, either reports an error,
                   or Verilator reports a warning
``elab``           Yosys is missing or fails, or ``stat.txt`` holds no
                   cell count
``formal``         a run ends without ``PASS`` in its status file, or no
                   run was found at all
``test-units``     a unit log has no closing count line or counts no test
``test-top``       a run is not ``PASS`` and not listed, no run passed, or
                   a result file is missing
``coverage``       a data file of a unit testbench or of a passing
                   top-level run is missing, empty or holds a line that is
                   not a coverage point, no cover point is found, or an
                   exclusion has no reason
``mutants``        a row does not build, has no schema or line, its clean
                   run fails, a run times out or crashes without a failure
                   message, the table holds fewer than 30 live rows, or more
                   than two rows are waived
================== ======================================================

========================
Continuous integration
========================

CI runs ``.ci/run`` on a clean checkout. The script installs the Debian
packages the checks need when they are missing (zlib, make, gcc, g++ and
ccache) and NumPy (from pip, or from Debian's ``python3-numpy`` where pip
refuses to install), stops when Verilator, slang, Yosys, SymbiYosys, ccache
or Python is not on the path, and then runs the make targets of the README's
test command with ``JOBS`` set to the number of cores. Every target writes
its output to ``build/ci/<target>.log``, which is printed whole when the
target ends, followed by its time and exit status. The run ends with one
line per target and fails if any target failed or never ran. Nothing is
read from the home directory, so an empty ``HOME`` is fine.

Running the checks side by side
===============================

Most of CI's time goes into two top-level Verilator builds, the one of
``make test`` and the schemata copy of ``make mutants``, and into the
top-level runs. Each build spends its first minutes in Verilator's front
end, which uses one core, and lint is two single-core Verilator runs. The
targets are therefore run as three chains side by side:

============ ============================================================
Chain        Targets, in order
============ ============================================================
1            ``lint``, ``elab``, ``formal``
2            ``test``, then ``coverage``
3            ``mutants``
============ ============================================================

Every target runs even when an earlier one in its chain has failed, since
none of them reads another's results except ``coverage``, which reads the
data of ``make test``.

Inside ``make test`` the table and register checks run first. The NAND
model self-test, the four unit testbenches and the top-level build then
run side by side, so the top-level front end overlaps the unit builds,
and the top-level runs start when the build is done. The unit testbenches
build ``JOBS / 2`` at a time with two compile jobs each
(``UNIT_PARALLEL``). A failing unit testbench no longer stops the
top-level runs, and ``make test`` fails at the end if any part failed.

What each full-design build checks
==================================

Four targets verilate the whole design, and each of them checks something
the others cannot, so none of them was dropped:

======================== ==================================================
Build                    Why it stays
======================== ==================================================
``lint-rtl``             Verilator ``-Wall`` on the RTL alone. A bound
                         checker that reads a signal hides it from
                         ``UNUSEDSIGNAL`` (tried on a two-module example),
                         so only this run finds an unused RTL signal.
``lint-checkers``        Verilator ``-Wall`` on the RTL with the bound
                         checkers, for the checkers' own warnings.
``make test``            The testbench build, with coverage.
``make mutants``         The schemata copy. Its RTL holds every top-level
                         mutant behind ``mnf_mutant_pkg::active``, so it
                         cannot share the test build's generated code. A
                         mutant may never be a switch in the product, and
                         the package also changes the symbol table that
                         every generated file includes, so the compiler
                         cache finds nothing of the test build either.
======================== ==================================================

What could be shared was the mutants' unit rows. They used to build one
copy of the tree per row (11 builds). Each unit testbench now gets one
schemata copy for all its rows, as the top level does, so the unit rows
take four builds, each followed by a clean run and one run per row.

The top-level build
===================

The testbench is verilated and then compiled with the generated makefile,
and the build log (``build/tb_top/build.log``) ends with the time of each
step. Verilator inlines every task of ``tb_top`` into the coroutine of its
initial block, which holds all the tests, and it cannot split a coroutine
across files. That function alone is a 6 MB file of 75,000 lines, and gcc
needs more than a quarter of an hour of one core for it at ``-O1``. The
Makefile compiles every generated file over 4 MB (``TB_HUGE_BYTES``) at
``-O0``, which took 113 s for this file, and the build log names the files
it picked. The file is compiled without the precompiled header, because a
header built at ``-O1`` is refused at ``-O0``. The rest of the model keeps
``-O1``.

The longest top-level runs start first (``TOP_LONG`` in the Makefile, taken
from the wall-clock times of a whole run), so that no long run is left
alone at the end. The order changes no result.

Measured times
==============

The figures below were taken with ``JOBS=2`` on the shared machine while
other builds, runs and synthesis were going on, at load averages of 25 to
30 on eight cores. They are upper bounds, and they cannot be added up to a
CI time. A whole ``.ci/run`` has not been timed in this revision.

=================================== ================= ==========================================
Step                                Time              Make target
=================================== ================= ==========================================
Lint, the three runs side by side   2,319 s           ``make lint``
Top-level front end                 1,162 s           ``make build/tb_top/Vtb_top``
Top-level C++ compile and link      34 s, from the    ``make build/tb_top/Vtb_top``
                                    compiler cache
Unit testbenches, built and run     1,730 s           ``make test-units``
one at a time
``tb_ms`` build alone               19 min            ``make test-units``
``tb_ms`` run                       148 s             ``make test-units``
``tb_enc`` mutant rows: schemata    329 s, of which   ``python3 scripts/mutants.py run --units
build, clean run and two rows       317 s build       enc``
Top-level mutant schemata build     4,592 s           ``python3 scripts/mutants.py run --units
                                                      xor --only M29 M31``
M29 and M31 with the clean run      211 s             as above
``holes_param_page`` (seed 705)     67 s              ``make top-one-holes_param_page:705``
``holes_miscorrect`` (seed 704)     1,317 s           ``make top-one-holes_miscorrect:704``
=================================== ================= ==========================================

The compiler cache is shared with other builds of the same sources on this
machine, so the C++ figures are those of a warm cache. The
``tb_sched`` build took 40 s for the same reason. The figures of the
revision before, at load averages of 7 to 20, were 251 s for lint and 282 s
for the top-level front end, so the single-core steps ran four to nine
times slower here.

The cost of the two build choices on the runs was measured earlier with
``program_read`` (seed 103), two runs side by side so that both saw the
same load. With the test coroutine at ``-O0`` a run needed 30.3 s of CPU
time against 28.9 s with the whole model at ``-O1``, about 5 % more. A run
with coverage needed 14.1 s against 10.0 s without it, so the coverage
instrumentation of ``make test`` costs about 40 % of the run time, which is
why the mutant copies leave it out.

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
``test``           a unit log has no closing count line or counts no test,
                   the testbench does not build, a top-level run is not
                   ``PASS`` and not listed, no run passed, or a result
                   file is missing
``coverage``       a data file of a unit testbench or of a passing
                   top-level run is missing, empty or holds a line that is
                   not a coverage point, no cover point is found, or an
                   exclusion has no reason
``mutants``        a row does not build, has no schema or line (a waived
                   or proved row included), its clean run fails, a run
                   times out or crashes without a failure message, the
                   table holds fewer than 30 live rows, or more than two
                   rows are waived
================== ======================================================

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
run side by side, so the top-level front end overlaps the unit builds.
The top-level runs start as soon as the testbench is built, even when a
unit testbench is still building or running. The unit testbenches build
``JOBS / 2`` at a time with two compile jobs each (``UNIT_PARALLEL``). A
failing unit testbench does not stop the top-level runs, and ``make test``
fails at the end if any part failed, or with ``test-top: not run`` when
the testbench did not build.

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
across files. That function alone is an 8 MB file of 103,000 lines, and
gcc needs more than a quarter of an hour of one core for it at ``-O1``.
The Makefile compiles every generated file over 4 MB (``TB_HUGE_BYTES``)
at ``-O0``, which took 113 s when the file was 6 MB, and the build log
names the files it picked. The file is compiled without the precompiled
header, because a header built at ``-O1`` is refused at ``-O0``. The rest
of the model keeps ``-O1``.

This file is named first on the make line of the C++ step, so its compile
starts at once and runs beside the other 243 compiles. Before, make
reached it near the end. In a CI run of the integration head before this
change it was launched as the 242nd of 244 compiles and ended 7.5 minutes
after all the others, in a C++ step of 2,412 s at a load of about 30 (the
testbench build of ``make test``). Started first, it would have ended
before them, so we expect the C++ step to lose about a fifth of its time,
or roughly a minute of the 700 s build on an idle machine.

The longest top-level runs start first (``TOP_LONG`` in the Makefile, taken
from the wall-clock times of a whole run), so that no long run is left
alone at the end. The order changes no result.

Where the time goes
===================

In the last whole run of the integration head (3,358 s), the chains ended
as follows:

=================== ========== =============================================
Chain               Time       Largest part
=================== ========== =============================================
``lint``, ``elab``, 1,433 s    ``elab`` (522 s)
``formal``
``test``,           3,358 s    114 top-level runs at eight jobs, about
``coverage``                   2,600 s after a 700 s top-level build
``mutants``         1,510 s    top-level schemata build (1,122 s)
=================== ========== =============================================

Only the second chain sets the CI time, and the cores are busy from start
to end, so a saving counts only when it shortens the top-level build or the
runs, or removes work from the machine. Three changes were made:

* The top-level runs start when the testbench is built instead of waiting
  for the unit testbenches. This saves the time by which the last unit
  testbench ends after the top-level build. In a CI run of the integration
  head that was nothing, because ``tb_ms`` had passed 39 minutes before
  the build ended, but in the revision before, ``tb_ms`` alone took 19
  minutes to build at a load of 25 to 30, about as long as the top-level
  front end.
* The coroutine file of the top-level build starts first (see above). The
  mutants' top-level schemata build uses the same rule and gains the same.
* The longest top-level runs start first, as before (``TOP_LONG``), and
  ``holes_miscorrect`` (seed 704) joins the head of that list. It was left
  out and sat 84th of 118, although its timed run (1,317 s) was longer
  than the ``rec_soft`` run of this revision (1,101 s). Started that late,
  it can outlast all the other runs.

Together we expect a few minutes from these, which leaves CI well past its
half-hour aim. The runs are the reason. They kept eight jobs busy for
about 2,600 s, most of that time with the other chains done, which is well
over the 14,400 CPU seconds that eight cores give in half an hour. No order
or overlap of the targets can fix that. It takes shorter or fewer top-level
tests.

The following were looked at and kept, because each is a check of its own
or cannot be shared:

* ``lint-rtl`` and ``lint-checkers`` needed 181 s and 192 s of CPU time in
  the same CI run. Both are needed (see above), and they run on the first
  chain, which ends long before the second.
* ``lint-slang`` reads ``rtl/sim_models.f``, while ``elab`` reads
  ``syn/macro_stubs.v`` through Yosys. The slang run took 2.3 s of CPU
  time (``make lint-slang``), so folding it into ``elab`` would save
  nothing worth the memory models it no longer read.
* The test and mutant top-level builds cannot share objects or cache hits,
  since their flags and symbol tables differ (see above).
* Coverage costs about 40 % of each top-level run, but ``make coverage``
  needs the data of every passing run.

Measured times
==============

The figures below were taken with ``JOBS=2`` on the shared machine while
other builds and runs were going on, at load averages of 25 to 40 on eight
cores, except where a CI run is named. They are upper bounds, and they
cannot be added up to a CI time. A whole ``.ci/run`` has not been timed in
this revision.

====================================== ================== ================================
Step                                   Time               Make target
====================================== ================== ================================
``lint-rtl``                           700 s, 216 s CPU   ``make lint-rtl``
``lint-rtl`` in a CI run               255 s, 181 s CPU   ``make lint``
``lint-checkers`` in a CI run          270 s, 192 s CPU   ``make lint``
``lint-slang``                         14 s, 2.3 s CPU    ``make lint-slang``
``elab``                               566 s              ``make elab``
``tb_ms`` build                        507 s              ``make unit-tb_ms``
``tb_ms`` run                          109 s, 43 s CPU    ``make unit-tb_ms``
Top-level front end                    669 s              ``make build/tb_top/Vtb_top``
Top-level C++ compile and link         1,446 s            ``make build/tb_top/Vtb_top``
Top-level build in a CI run, 8 jobs    538 s and 2,412 s  ``make test``
``xor_stripe`` (seed 1)                92 s, 28 s CPU     ``make top-one-xor_stripe:1``
``read_preload`` (seed 102)            179 s, 40 s CPU    ``make top-one-read_preload:102``
``dr5_alloc_mixed`` (seed 705)         847 s, 205 s CPU   ``make top-one-dr5_alloc_mixed:705``
``rec_soft`` (seed 402)                1,101 s, 265 s CPU ``make top-one-rec_soft:402``
``holes_miscorrect`` (seed 704),       1,317 s            ``make top-one-holes_miscorrect:704``
revision before
====================================== ================== ================================

The times of the revision before, at load averages of 7 to 20, were 251 s
for lint and 282 s for the top-level front end, so the single-core steps
ran two to three times slower here.

The cost of the two build choices on the runs was measured earlier with
``program_read`` (seed 103), two runs side by side so that both saw the
same load. With the test coroutine at ``-O0`` a run needed 30.3 s of CPU
time against 28.9 s with the whole model at ``-O1``, about 5 % more. A run
with coverage needed 14.1 s against 10.0 s without it, so the coverage
instrumentation of ``make test`` costs about 40 % of the run time, which is
why the mutant copies leave it out.

We also tried ``-O2`` for the generated code instead of ``-O1``, on
``tb_sched`` with its coverage, because a top-level build at ``-O2`` would
not have finished in time on the loaded machine. The build needed 132 s of
CPU time against 94 s, and two pairs of runs side by side needed 13.4 s and
13.0 s against 12.3 s and 12.8 s, so ``-O2`` gains nothing there and the
Makefile keeps ``-O1``. The top level was not measured.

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

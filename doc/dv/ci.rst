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
across files. That function alone is a 10.6 MB file of 132,000 lines
(``Vtb_top_tb_top__1.cpp``), and gcc needs more than a quarter of an hour
of one core for it at ``-O1``. The Makefile compiles every generated file
over 4 MB (``TB_HUGE_BYTES``) at ``-O0``, which takes 199 s of CPU time and
2.8 GB of memory for this file, and the build log names the files it
picked. The file is compiled without the precompiled header, because a
header built at ``-O1`` is refused at ``-O0``. The rest of the model keeps
``-O1``.

This file is named first on the make line of the C++ step, so its compile
starts at once and runs beside the other 243 compiles instead of after
them. In the last CI run the C++ step took 371 s at eight jobs.

Run order
=========

The top-level runs are started longest first, so that no long run is left
alone at the end while the other jobs sit idle. ``TOP_LONG`` in the Makefile
lists every test that needed 100 s of CPU time or more in the last timed CI
run, longest first. The other tests follow in reverse list order, because a
test added since that run has no time yet and may be long, and the oldest
tests of the list are the short directed ones. The order changes no result,
and ``test-top`` still fails unless every entry of the list left a result.
Refresh ``TOP_LONG`` from the ``cpu`` line at the end of each run log when a
CI run shows a long test outside it.

Where the time goes
===================

The last whole ``.ci/run`` (on a quiet machine, ``JOBS=8``) took 3,435 s.
The three chains ended as follows:

=================== ========== =============================================
Chain               Time       Largest part
=================== ========== =============================================
``lint``, ``elab``, 686 s      ``lint`` (315 s), ``elab`` (274 s)
``formal``
``test``,           3,435 s    129 top-level runs, 2,714 s after a 711 s
``coverage``                   top-level build
``mutants``         972 s      top-level schemata build (705 s)
=================== ========== =============================================

Only the second chain sets the CI time. Its top-level build took 340 s in
Verilator and 371 s in the C++ compile and link. The runs then needed
18,800 s of CPU time in all, which is 2,350 s of eight jobs even if they
were packed perfectly. With the build in front, that alone is about 3,060 s
against the half-hour aim, so no order of the runs and no overlap of the
chains can reach it. A few tests hold most of that time:

=========================== ====== ============== ========================
Test                        Seeds  CPU time       Share of all runs
=========================== ====== ============== ========================
``random_mix``              6      5,009 s        27 %
``ver_reset_random``        3      1,929 s        10 %
``ver_group_random``        3      1,281 s        7 %
``channel_reset``           3      1,082 s        6 %
``reset_queued``            1      538 s          3 %
the other 113 runs          113    8,963 s        48 %
=========================== ====== ============== ========================

The CPU times are the ``cpu`` line of each run log. ``ver_reset_random``
and ``reset_queued`` are known failures, which stop without that line, so
their times are wall-clock times from the replay described below. The
``random_mix`` runs simulate 1.0 to 2.0 million cycles each at about 2,000
cycles per second.

The old run order was the reason for part of the gap between 2,350 s and the
2,714 s the runs took. The longest tests were not at the head of the list,
and the three ``ver_reset_random`` runs, near the end of the list, started
about 1,950 s into the runs and ended last. We replayed the CPU times of
that run through eight job slots. Replayed in the old order, the end times
of the runs also give the start and length of the known failures. The old
order ends after 2,604 s, the new order after 2,386 s, so we expect the new
order to save about 220 s of a CI run on a quiet machine. A whole
``.ci/run`` with the new order has not been timed.

Where the simulation spends its time
------------------------------------

A ``perf`` profile of ``program_read`` (seed 103, 39,241 cycles, 26 s of CPU time
at a load of about 2) puts 71 % of the samples in the flop updates of the design
(``_nba_sequent`` functions), 15 % in the combinational functions and 1 %
in writing the coverage data. The NAND models and the reference model show
up at under 1 % each. The run time is the design evaluated once per cycle,
so only fewer cycles or fewer runs shorten it much.

Compiler and Verilator options
==============================

The following were tried or looked at, and the Makefile keeps its options:

* ``-O2`` for the generated code instead of ``-O1`` (``OPT_FAST``). The
  hot functions are single functions of 1 MB to 2 MB of source, one to a
  file. At ``-O1`` gcc compiles such a file (``Vtb_top_tb_top__49.cpp``,
  1.2 MB) in 5.4 s of CPU time. At ``-O2`` the same file had not finished
  after 17.5 minutes at a load of 20 to 30 and was stopped. We linked a
  testbench in which the 52 files that had finished at ``-O2`` replaced
  their ``-O1`` objects. Those files hold 88 % of the profile samples of
  ``program_read``. Run side by side with the CI binary, it needed 32.2 s
  against 31.0 s of CPU time for ``program_read`` (seed 103) and 265 s
  against 276 s for ``xor_regen`` (seed 1), with identical logs and
  coverage data. That is within the noise of the loaded machine, and the
  compile cost alone rules it out.
* ``--x-assign`` and ``--x-initial`` stay at ``unique`` and were not
  tried at ``fast``. The tests run with ``+verilator+rand+reset+2``, which
  needs ``--x-initial unique``, and ``--x-assign fast`` can change the value
  an X takes and so the results.
* Output splitting was not tried. Verilator cannot split the coroutine
  that holds the tests (see above), and the other large files hold one or
  two functions each, which a smaller ``--output-split`` would not break
  up. Grouping files (``--output-groups``) would lengthen the longest
  compiles.
* ccache. In the last CI run 52 of 757 compiles hit the cache, because
  the builds of a clean run share little. It stays, since a second build
  of the same tree (the usual case outside CI) gains from it.
* Coverage costs about 40 % of each run, but ``make coverage`` needs the
  data of every passing run.

Lint, elaboration and the mutant build are off the critical path, and each
checks something of its own (see above), so they were left as they are. We
also did not lower the priority of the other chains with ``nice``. The
mutant runs and the formal proofs have wall-clock limits (1,800 s each), and
a starved run would then fail its check.

Measured times
==============

Figures marked CI come from the log and run files of the last whole
``.ci/run``. The others were taken with ``JOBS=2`` on the shared machine,
beside other builds and runs at load averages of 20 to 30, and are upper
bounds.

====================================== ==================== ================================
Step                                   Time                 Make target
====================================== ==================== ================================
``lint-rtl`` (CI)                      303 s, 202 s CPU     ``make lint``
``lint-checkers`` (CI)                 315 s, 215 s CPU     ``make lint``
``elab`` (CI)                          274 s                ``make elab``
``formal`` (CI)                        97 s                 ``make formal``
Top-level front end (CI)               340 s                ``make test``
Top-level C++ compile and link (CI)    371 s                ``make test``
Top-level runs, 129 at 8 jobs (CI)     2,714 s              ``make test``
``mutants`` (CI)                       972 s                ``make mutants``
``program_read`` (seed 103)            31.0 s CPU           ``make top-one-program_read:103``
``xor_regen`` (seed 1)                 276 s CPU            ``make top-one-xor_regen:1``
``Vtb_top_tb_top__49.cpp`` at ``-O1``  5.4 s CPU            ``make build/tb_top/Vtb_top``
``Vtb_top_tb_top__1.cpp`` at ``-O0``   199 s CPU, 2.8 GB    ``make build/tb_top/Vtb_top``
====================================== ==================== ================================

Two figures from an earlier revision still hold for the build choices, both
from ``program_read`` (seed 103) with two runs side by side. With the test
coroutine at ``-O0`` a run needed 30.3 s of CPU time against 28.9 s with
the whole model at ``-O1``, about 5 % more. A run with coverage needed
14.1 s against 10.0 s without it.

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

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
check unless ``tests/cases/known_failures.list`` names it as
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

Mutants
=======

The mutants are one-line faults in ``dv/mutants/mutants.tsv``, drawn with
``python3 scripts/mutants.py draw --unit <unit> --count <n> --test
<name:seed>``. Each row names the line, its old and new text and the test
that must fail on it. A row is never removed. A row whose line no longer
exists is marked ``gone`` and one whose mutant does not compile is marked
``does not build``, each with the reason in its note. An equivalent mutant is
marked ``waived`` with the argument.

``make mutants`` runs the rows of the units in ``dv/mutants/enabled.list``.
A row keeps its drawn line number. When the file has changed since the draw,
the script follows the line through ``git diff`` from the commit that added
the row, and takes the only exact match of the old text when there is no
history. A line that cannot be found this way is reported ``gone`` and fails
the run until the table says so.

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

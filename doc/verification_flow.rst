Coverage and mutants
====================

Two make targets judge the tests themselves.
``make coverage`` measures which lines and branches of the shipped RTL the tests reach and whether every cover point of the test plan was hit.
``make mutants`` plants one-line faults in copies of the RTL and checks that the named test catches each of them.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Command
     - Effect
   * - ``make coverage``
     - Every test under Verilator with coverage, then the merged report. Fails below ``COVERAGE_MIN`` (90) percent of lines or branches, on a cover point never hit, or on a failing test.
   * - ``make mutants``
     - Every row of the mutant table, on the default simulator. Fails on a survivor that is not waived, a time-out or a run that cannot be judged.
   * - ``make mutants MUTANT_UNITS="dma regs"``
     - Only the rows whose file lies in ``rtl/wr_dma/`` or ``rtl/wr_regs/``.
   * - ``make mutants-equiv``
     - Every equivalence proof in ``dv/mutants/equiv/``. Fails on a proof that fails or is undecided.
   * - ``python3 dv/coverage/coverage.py --no-run``
     - The report again from the data of the last run, for example after editing the exclusions.

Coverage
--------

``make coverage`` runs every declared test through ``dv/run_tests.py`` with ``SIM=verilator COVERAGE=1``, which adds ``--coverage-line`` and ``--coverage-user`` to the build.
Tests build in ``build/coverage/sim`` and run in ``build/coverage/run``, up to one test per core.
Every harness must write ``coverage.dat`` in its run folder when it is built with coverage (``VM_COVERAGE`` set), and a test that writes none fails the target.
Instrumented builds run at about half the speed of plain Verilator builds, so every time limit is multiplied by ``COVERAGE_TIME_SCALE`` (3).
Beside the tests, the target builds ``wr_top`` from the simulation file list as a coverage model and writes its points before the first cycle, so every point of the design is present with a count of zero.
Code that no test reaches therefore counts as missed instead of disappearing from the totals.
``verilator_coverage`` merges the model and the test files into ``build/coverage/merged.dat``.

The figures cover the design files of the shipped file list ``rtl/wr_top.f`` that lie in ``rtl/common/`` or ``rtl/wr_*/``.
Checkers, binds, testbenches and generated constant tables (files whose first lines say they are generated) are left out.
Points are merged over instances and tests by file, line, column and kind, so a line reached in any instance in any test counts as reached.

Lines
~~~~~

Every line coverage point of Verilator lists the source lines of its block.
A line is measured when some point lists it, and covered when at least one of those points was hit.
Continuous assignments carry no line point, so they count only through the branches of a conditional operator.

Branches
~~~~~~~~

Verilator 5.052 counts branches only in part of its data.
A two-armed ``if`` and the conditional operator on the right of an assignment get branch points (``if`` and ``else``, ``cond_then`` and ``cond_else``), and an ``if`` without ``else`` also gets an ``else`` point for the arm not written.
The arms of an ``if``-``else if`` chain and the items of a ``case`` appear only as line points, named ``elsif`` for every arm of a chain but the last, ``if`` and ``else`` for the last ``if`` and the final ``else``, and ``case`` for each item, ``default`` included.
Its lcov output counts as branches only lines that hold more than one point, which misses most chain arms and case items.

The branch figure is therefore derived from the points.
Every point named ``if``, ``else``, ``elsif``, ``case``, ``cond_then`` or ``cond_else`` is one branch arm, whatever its type, and the arm is taken when its count is above zero.
A chain without a final ``else`` gets an ``else`` point for the case in which no condition holds.
A ``case`` without ``default`` has no arm for a value that matches no item, because Verilator adds no point for it.

Cover points
~~~~~~~~~~~~

Every ``cover property`` and every covergroup bin in a file under ``rtl/`` or ``dv/`` that the model or a test compiles is listed with its hit count, merged over instances.
A cover point that was never hit fails the target.
The checkers of units that no test runs yet are in the model, so their cover points are listed as never hit.

Exclusions
~~~~~~~~~~

Exclude only code that no legal stimulus can reach, such as the ``default`` arm of a ``case`` over every value of its selector.
Code that is hard to reach needs a test instead.
``dv/coverage/exclusions.txt`` holds one exclusion a line, with the file, a line or line range, and the reason::

    rtl/wr_unit/wr_unit_part.sv 120-124 Default arm of a case over every value of a two-bit state

An exclusion drops the measured lines in its range, and every branch arm whose lines all lie in the range.
An arm without lines of its own, such as an ``else`` that is not written, lies on the line of its ``if``.
The report prints how many lines and branches were excluded.
An entry without a reason, for a file that is not measured, or that excludes nothing fails the target, which keeps entries from going stale when the RTL moves.
If excluded code was reached after all, the report notes it.

Results
~~~~~~~

The target prints the figures per unit and in total, the exclusions and the cover points.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - File in ``build/coverage/``
     - Contents
   * - ``report.txt``
     - The printed report, with every line never reached and every branch arm never taken.
   * - ``annotated/``
     - The measured files with the count of each line, from ``verilator_coverage --annotate``. A ``%`` marks a line that was never reached.
   * - ``merged.dat``
     - Every point of the model and the tests.
   * - ``shipped.dat``, ``shipped.info``
     - The points of the measured files, merged over instances, as Verilator data and as lcov data.
   * - ``model.log``, ``model/``
     - Build of the coverage model.

Run time
~~~~~~~~

With coverage, the top-level testbench simulates at about 0.1 million cycles a second, against 0.18 million without it, and ``top_one_burst`` alone takes 6 minutes to run after a build of 2 to 3 minutes.
On 8 cores shared with other work, the unit tests took about 10 minutes of a coverage run and the coverage model 3 minutes.
The top-level tests need the scaled time limits, because 14 of the 15 ran out of time with their own.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 30 one-line faults across the units.
``dv/mutants/draw_mutants.py`` draws the lines once with ``shuf`` from a fixed random source, half of them in control logic, and gives each line the first operator of a fixed list that applies to it.
The table is committed before any run.
Later draws only add rows, and a row leaves the table only if it does not build or its line is gone.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Column
     - Contents
   * - ``id``
     - Name of the mutant, such as ``M07``.
   * - ``file``, ``line``
     - The mutated line.
   * - ``class``
     - ``control`` or ``data``.
   * - ``old``, ``new``
     - The line before and after the fault, without indentation.
   * - ``test``
     - The test that should catch the fault, or several separated by commas. ``@dma`` stands for every test whose name begins with ``dma_``.

Running
~~~~~~~

``make mutants`` runs ``dv/mutants/run_mutants.py``.
It first runs every named test once on an unchanged copy in ``build/mutants/baseline``, because a test that already fails would kill every mutant.
It then takes the rows in parallel, up to one per core.
For each row it copies ``rtl/``, ``dv/``, ``sw/``, ``tools/``, the ``Makefile`` and every other folder that holds a makefile of the build (such as ``formal/``) into ``build/mutants/<id>/``, checks that the line still reads the old text, and replaces it by the new text with the old indentation.
It builds and runs each named test in the copy with ``make build-<test>`` and ``make run-<test>``, in the order given, and stops at the first test that kills the mutant.
The tree itself is never touched.

The run of a test may take twice the test's own time limit plus two minutes of wall-clock time, and a build 30 minutes.

Verdicts
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 56 28

   * - Verdict
     - Meaning
     - Effect
   * - killed
     - A test failed by a check, an assertion or its cycle watchdog.
     - Counts for the score.
   * - survived
     - Every named test passed.
     - Fails the run.
   * - waived
     - A survivor listed in ``dv/mutants/waivers.txt``.
     - Counts against the score only.
   * - equivalent
     - A survivor whose proof in ``dv/mutants/equiv/<id>/`` passes. The runner runs the proof, or reuses a passing one whose inputs are unchanged.
     - Counts neither for nor against the score.
   * - build error
     - The mutated copy does not build.
     - Reported, and the row leaves the table.
   * - line gone
     - The line no longer reads the old text.
     - Reported, and the row leaves the table.
   * - time-out
     - A test reached its time limit or the wall-clock limit. A time-out is not a kill.
     - Fails the run.
   * - error
     - A test crashed without a verdict, a named test is not declared, or it fails without the mutant.
     - Fails the run.

The score is the share of killed mutants among the rows that build and whose line is still there.
A survivor gets a new test, or a proof that it is equivalent to the design (eqy or mcy), and at most two survivors may be waived.
Each proof folder holds ``<id>.eqy`` and ``mutate.sh``, which writes the mutated copy of the row into ``build/mutants_equiv/<id>/``.
``dv/mutants/waivers.txt`` holds one waiver a line, the mutant's id and the reason.

A unit's rows join CI once its own tests pass, through ``MUTANT_UNITS``.

The runner prints one line per mutant and a summary, and writes ``build/mutants/results.tsv``.
The output of each mutant's builds and runs is in ``build/mutants/<id>.log``.
The copy of a killed mutant keeps its run folders but not its builds.

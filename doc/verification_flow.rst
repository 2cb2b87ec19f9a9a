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
     - The unit tests, less those of ``COVERAGE_REPEATS``, ``COVERAGE_REACHED`` and ``COVERAGE_SLOW_BUILDS``, under Verilator with coverage, through the test runner, then the merged report. Fails below ``COVERAGE_MIN`` (90) percent of lines or branches, on a design module or checker cover property missing from the data, on a cover point never hit, or on a failing test.
   * - ``make mutants``
     - Every row of the mutant table, on the default simulator. Fails on a survivor that is not waived, a time-out or a run that cannot be judged.
   * - ``make mutants MUTANT_UNITS="dma regs"``
     - Only the rows whose file lies in ``rtl/wr_dma/`` or ``rtl/wr_regs/``.
   * - ``make mutants-equiv``
     - Every equivalence proof in ``dv/mutants/equiv/``, each with ``NPROC`` eqy jobs. Fails on a proof that fails or is undecided.
   * - ``make mutants-equiv MUTANT_PROOFS="M10 M41"``
     - Only the proofs of these rows.
   * - ``make coverage-report``
     - The report again from the data of the last run, for example after editing the exclusions.

Coverage
--------

``make coverage`` hands the unit tests to the test runner with ``SIM=verilator COVERAGE=1``, which adds ``--coverage-line`` and ``--coverage-user`` to the builds, and then runs ``dv/coverage/coverage.py`` on their data.
Tests build in ``build/coverage/sim`` and run in ``build/coverage/run``, apart from the folders of ``make test``.
Tests with the same testbench, sources and flags share one build (see Test runner), so each unit harness is built once for all its tests.
The run holds no top-level case by default (see Top-level cases).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Make variable
     - Effect
   * - ``COVERAGE_TOP_CASES``
     - Top-level cases to add to the run, none by default. They share one coverage build of ``tb_top``.
   * - ``COVERAGE_REPEATS``
     - Unit tests left out of the run: the statistical lane and search tests, which repeat trials on lines and branches that shorter tests reach (see Repeated trials).
   * - ``COVERAGE_REACHED``
     - Unit tests left out of the run because the rest of it reaches every line, branch and checker cover point that they reach (see Tests reached by others).
   * - ``COVERAGE_SLOW_BUILDS``
     - Unit tests left out of the run for the time of their coverage build, ``lane_lock`` by default (see Tests reached by others).
   * - ``COVERAGE_JOBS``
     - Tests at once, one per core by default.
   * - ``COVERAGE_TIME_SCALE``
     - Factor on every test's time limit (3), because instrumented builds run at about half the speed and the tests run side by side.
   * - ``COVERAGE_MIN``
     - Least line and branch coverage in percent (90).
   * - ``COVERAGE_DIR``
     - Output folder, ``build/coverage`` by default. Pass your own folder when other runs share the machine.

A test fails the target for the same reasons as in ``make test``, and also when it writes no ``coverage.dat``.
The known-issues list does not apply, so a listed test that fails also fails the target.
Every harness writes ``coverage.dat`` in its run folder when it is built with coverage (``VM_COVERAGE`` set).
The script still judges the data of the tests that passed, so one failing test does not hide the figures.

A coverage file holds the points of every module that its test compiled, reached or not, so code that a test compiles but never runs counts as missed.
Code that no test of the run compiles would instead drop out of the totals.
The script therefore checks the data against the file lists before it counts.
Every module of a design file in ``rtl/wr_top.f`` that holds an ``always`` or ``initial`` block or a conditional operator must have points in the data, and every ``cover property`` of the checker files in ``rtl/wr_top_sim.f`` must appear in it, or the target fails.
Packages, interfaces and modules of wiring alone carry no points and are not checked.
The check works by module, so a ``generate`` branch that only the parameters of the whole block build would still drop out unnoticed.
On the data of the last run with the top-level cases, the unit tests alone held the same 4,744 lines and 1,876 branch arms as the whole run.
``verilator_coverage`` merges the files of the chosen tests into ``merged.dat``, writes its lines as lcov data into ``merged.info`` and annotates the sources.
The script reads the line counts from ``merged.info`` and the branch arms and cover properties from ``merged.dat``.

The figures cover the design files in ``rtl/common/`` and ``rtl/wr_*/``, which are the files of the shipped file list ``rtl/wr_top.f`` outside ``rtl/top/``.
Checkers, binds, formal property files (``*_props.sv``), testbenches and generated constant tables (files whose first lines say they are generated) are left out.
Points are merged over instances and tests, so a line or branch reached in any instance in any test counts as reached.

Top-level cases
~~~~~~~~~~~~~~~

``make coverage`` runs no top-level case.
The coverage build of ``tb_top`` takes 13 to 17 minutes on 2 cores before its first case can start, and the four cases that the run used to hold (``top_registers``, ``top_axi_error``, ``top_burst_abort`` and ``top_host_actions``) then took about 3.5 to 27 minutes each with coverage.
They run in ``make test`` on its normal build instead, like every other top-level case.
To measure a case anyway, name it in ``COVERAGE_TOP_CASES`` (``make coverage COVERAGE_TOP_CASES=top_registers``), and the target adds up its plan cover points as well.

Without the top-level cases the run no longer counts the following:

* The plan's cover points, which only the harness of the whole block counts. Every one of them is now measured outside the coverage run (see Cover points), and the case files of the four cases name the 21 points that the run used to count in ``expect_cover`` lines, so ``make test`` fails a case that misses one.
* The glue of ``wr_top`` in ``rtl/top/``, which the figures never measured.
* The lines and branches of the units that only the whole block drives. In the last run with the four cases these were 13 lines and 12 branch arms, and two unit tests now reach all of them (see the table below). The positive saturation of the combined prompt, which only ``lane_lock`` reached, is lost (see Tests reached by others).

``top_selftest`` holds no RTL and is not run.

Repeated trials
~~~~~~~~~~~~~~~

The statistical lane and search tests (``lane_ber``, ``lane_r1``, ``lane_r1_late``, ``lane_estimates``, ``lane_estimates_ddc``, ``lane_gain_steps``, ``search_false``, ``search_detect``, ``search_strong``, ``search_rates``, ``search_false_rate0`` and ``search_detect_rate0``) run hundreds of bursts or windows through the same paths, and together they took about 1,670 s of processor time in the coverage run.
They are left out of it, and run only in ``make test``.
``dv/coverage/coverage.py`` on the data of a full coverage run of the release tree, once with every unit test and once without these twelve, gave the same figures: 3,628 of 3,638 lines, 1,369 of 1,389 branches and 12 of 12 checker cover properties.
``trk_long`` stays in the run, because it alone reaches two branches of ``wr_trk`` (``wr_trk_lock.sv`` line 39 and ``wr_trk_loop.sv`` line 53).

Directed tests for code that the other tests miss are declared in ``dv/covx/test.mk``, or with the other tests of their unit, and run in ``make test`` like every other test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``top_host_actions``
     - Case ``dv/covx/host_actions.case`` on ``tb_top``. A second commit to two searching channels while the first is pending, whose shadow writes must be refused, eight aborts into ring 1 with its consumer held, a move of ring 1 that leaves those records to drain, and a reset in traffic.
   * - ``top_burst_abort``
     - Case ``dv/covx/burst_abort.case`` on ``tb_top``. The burst of ``top_one_burst`` on channel 5, and a burst on channel 6 aborted 0.2 s after its start, whose ABORTED record must have In progress set.
   * - ``ingress_agc_limits``
     - ``tb_ingress`` with its own harness ``dv/covx/agc_limits.cpp``. A silent input raises the AGC's gain step to 127 and a full-scale input with GAIN_TARGET 1 lowers it to 0. The step must never move away from the limit it approaches, and must hold each limit for the last 10 power blocks or more.
   * - ``ctx_hold_abort``
     - ``tb_ctx`` with the directed helpers of the unit harness in ``dv/covx/ctx_hold_abort.cpp``. A header above the length limit holds a channel in DRAIN, and an abort 20 frames into the hold must write one ABORTED record and give the channel a new epoch. A failed detection in the rest of the hold must write no record, and every token and record must match the unit's model.
   * - ``regs_late_results``
     - ``tb_regs`` with its own harness ``dv/covx/late_results.cpp``. Pulses on ``late_result`` must count one a cycle in LATE_RESULTS and set the late-result bit of IRQ_STATUS, which raises ``irq_events`` only while enabled. A clear of the bit, and a write to the read-only count, leave the count alone, and a reset clears both.
   * - ``regs_readback``
     - Scenario of ``dv/regs/test_regs.cpp`` on ``tb_regs``. POWER and GAIN must read the AGC's inputs, and a write to POWER must change nothing. COALESCE_COUNT and COALESCE_TIMEOUT of every ring must read back what was written, masked, and reach the ring settings, and ERROR_ADDR_LO and ERROR_HI must read the ring's error address. Reads and writes of offsets 0x38 and 0x3C of a ring block must return PSLVERR. The SEARCH shadow word must read back masked and reach the shadow settings, and ACTIVE_SEARCH must read the search word of the channel's status answer. It reaches the 10 lines and 10 branch arms of ``wr_regs`` that only the top-level cases reached.
   * - ``chan_saturate``
     - Mode of ``dv/chan/test_chan.cpp`` on ``tb_chan``. 64 frames of full-scale samples of random sign, which the input rotation takes past full scale in both parts and at both ends 225 to 264 times each. ``check_chan.py`` models the saturation of the rotated sample, and every channel output must stay within 0.6 LSB RMS and 3 LSB of the model. It reaches the 3 lines and 2 branch arms of ``wr_chan_intake`` that only the top-level cases reached.

Tests reached by others
~~~~~~~~~~~~~~~~~~~~~~~

``COVERAGE_REACHED`` lists 17 more unit tests whose lines, branches and checker cover points the rest of the run reaches: ``trk_unit``, the four variants of ``trk_combine``, ``tsrch_unit``, three of the four ``tsrch_lanes`` tests, ``search_agc``, ``ctx_random``, ``ctx_early_end``, ``ddc_tones``, ``regs_late_results``, ``fsync_frame_cells``, ``vit_decode_cells`` and ``wrappers``.
They were found on the per-test data of one ``make coverage NPROC=3`` run with every other test.
The points of each test were merged over instances, and tests were dropped one at a time, the longest first, as long as the others still hit every point that the whole run hit.
``dv/coverage/coverage.py`` on the data of the remaining tests then gave the same figures and the same lists of lines and branch arms never reached.
Only tests that took 10 s or more are listed, because the shorter ones that the rest also reach took about 120 s together.
In that run the 17 took about 1,040 s of the runner's time, their own builds included, and the shared build of the search bench, which only ``search_agc`` used, took 87 s more.
They still run in ``make test``.
If new code shows up as missed, check whether one of them reaches it before you write a test for it.
``ingress_b_enable`` was on the list while ``top_registers`` was in the run, and is back in the run, because without that case it alone hits the two cover properties of the antenna B ingress checker (``c_enabled`` and ``c_disabled``).

Two long unit tests stay, because each alone reaches code that no other test does.
``ctx_hold_abort`` alone reaches one branch of ``wr_ctx_write.sv`` (line 124), and ``trk_long`` two branches of ``wr_trk`` (see Repeated trials).

``COVERAGE_SLOW_BUILDS`` leaves out ``lane_lock``, the only test of the lane bench that the run still held, because its coverage build takes about 10 minutes on 2 cores.
It alone reached the positive saturation of the combined prompt in ``wr_trk_join.sv`` (lines 75 and 76), which now counts as missed.
It reached those lines without a combined channel, because the saturation is evaluated every cycle on the weighing stage's sums, and those sums keep their random start value until a channel is weighed.
In the same way only ``trk_long`` and ``lane_lock``, whose benches hold no combined channel, reach the negative saturation (line 77), which therefore counts as reached.
No test drives a weighed sum to either limit, and the four ``trk_combine`` tests, which weigh both lanes up to full scale, reach neither.

Lines
~~~~~

Every line coverage point of Verilator names its own line and lists the source lines of its block.
``verilator_coverage`` gives each line the highest count of the points that name it either way, over every instance and test, and writes it to ``merged.info`` (``DA`` records) and ``annotated/``.
A line is measured when some point names it, and covered when its count is above zero.
Continuous assignments carry no line point, so they count only through the branches of a conditional operator.

The line of an ``if`` condition is also the own line of the ``else`` point of that ``if``, so it counts as reached whenever the condition was evaluated.
``annotated/`` marks such a line ``~`` while its ``then`` arm was never taken.
A rule that counted a line only through the blocks that list it would count that line as missed.
On the data of one run of ``make coverage``, that rule gives 3,501 of 3,516 lines (99.6 %) and the rule of ``verilator_coverage`` 3,507 (99.7 %).
The six lines hold the condition of an ``if`` or ``else if`` whose ``then`` arm counts no hit, four of them ahead of a ``return`` in a function (see below), and the measured lines and the branch figure are the same under both rules.

Verilator 5.052 counts no hit for a ``return`` inside an ``if`` arm of a function, because the function leaves before the arm's count.
Such arms count as missed even when they are taken.
The rounding arm of ``load_word`` in ``wr_chan_fft.sv`` and the saturating arm of ``negate_soft`` in ``wr_fsync.sv`` are taken, as the counts of the lines around them show, but they are left in the figures as missed.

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

The cover points of the test plan are the names in the last column of its table of requirements and findings.
The top-level harness counts them with ``cover("name")`` and prints each count at the end of a run (``cover ring_switch 1``), not into the Verilator data.
With top-level cases in the run, the target adds up these lines over their runs.

The plan names on lines that begin with "Measured outside the coverage run:" the points that the top-level tests of ``make test`` measure instead.
Since the run holds no top-level case, every point of the plan is on such a line.
Their case files name them in ``expect_cover`` lines, and a case fails when a point that it names was not hit.
The report marks such a point ``other``, with the case files that name it.
A plan point that the run did not hit fails the target when it is on no such line, or when no case file names it in an ``expect_cover`` line.
A name on that line that is not a cover point of the plan fails the target too.
Note that the check that a case hits its points runs only in ``make test``, and only for the cases that it runs, so a point that only a case of the full set names (``top_abort_rest``) is checked only when you run that case.

Every ``cover property`` of a checker that a test compiles is listed too, with its hit count merged over instances, and one that was never hit fails the target.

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
``report.txt`` lists every entry with the first source line it excludes, so that you can see when the RTL has moved under it.

Results
~~~~~~~

The target prints the figures per unit and in total, the exclusions, the cover points and a last summary line such as ``summary: lines 99.7%, branches 98.3%, cover points of the test plan 0 of 43 hit and 43 left to make test, checker cover properties 36 of 36 hit``.
It fails below ``COVERAGE_MIN`` percent of lines or of branches.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - File in ``build/coverage/``
     - Contents
   * - ``report.txt``
     - The printed report, with every line never reached and every branch arm never taken.
   * - ``annotated/``
     - The measured files with the count of each line, from ``verilator_coverage --annotate``. A ``%`` marks a line that was never reached and a ``~`` a line of which only some points were hit.
   * - ``merged.dat``
     - Every point of the chosen tests, with file names relative to the root of the tree. ``raw.dat`` holds the same points before the names were made relative.
   * - ``merged.info``
     - The count of every line of every file with coverage points, as lcov data.
   * - ``results.tsv``
     - The verdict of every test, as the test runner wrote it.
   * - ``run/``
     - Each test's run folder (``run/<test>/``), with ``sim.log`` and ``coverage.dat``, and the runner's logs of each build and test.

Run time
~~~~~~~~

With coverage, ``tb_top`` simulates at about 0.1 to 0.15 million cycles a second.
The runner builds the shared folders first, ``tb_top`` among them (2 to 8 minutes, by the load), and then starts the longest time limits first, so ``top_burst_abort`` (5 to 10 minutes) starts as soon as the builds are done.
The whole run takes about 43 minutes of processor time, so on 8 free cores its wall time is about 10 minutes.
On 2 cores (``taskset -c 2,3 make coverage COVERAGE_JOBS=2``) of a machine loaded by other work, a run took 34 minutes and reached 3,507 of 3,516 lines (99.7 %) and 1,327 of 1,345 branches (98.7 %), with 21 of the 24 cover points of the plan hit and the other three measured outside the run.
The earlier CI runs counted lines only through the blocks that list them, and reached 99.6 % of the lines (3,501) and 98.7 % of the branches on the same tests.
On the release RTL, whose tracker, DDC and AGC gained the gain path and the attack, the coverage step of the 2-core CI run of the Continuous integration section reached 3,628 of 3,638 lines (99.7 %) and 1,369 of 1,389 branches (98.6 %), with 21 of the 28 cover points of the plan hit and the other seven measured outside the run, in 1,901 s.
Without the statistical lane and search tests (see Repeated trials), the same step took 899 s in a later 2-core CI run of the release RTL, with the same line, branch and cover figures.

On the RTL with two-antenna combining, ``make coverage NPROC=3`` took 2,613 s on a machine whose load average stood at 20 to 45, with every test passed.
It reached 4,730 of 4,744 lines (99.7 %) and 1,846 of 1,876 branches (98.4 %), with 22 of the 43 cover points of the plan hit, the other 21 measured outside the run, and 36 of 36 checker cover properties.
Its longest parts were the run of ``top_burst_abort`` (1,550 s) and the coverage builds of the lane bench (1,415 s) and of ``tb_top`` (796 s).

Without the top-level cases and ``lane_lock`` (see Top-level cases), ``make coverage NPROC=3`` took 520 s with every test passed, with three tests at a time on cores 2 to 7 of a machine whose load average stood at 14 to 17.
It reached 4,728 of 4,744 lines (99.7 %) and 1,845 of 1,876 branches (98.3 %), with 36 of 36 checker cover properties, and left all 43 cover points of the plan to ``make test``.
Against the run with the four cases and ``lane_lock`` it misses only the 2 lines and 1 branch arm of the positive saturation of the combined prompt.
Its longest parts were ``trk_long`` (167 s) and the coverage builds of the two tracker benches (146 s each).
The runner's times of its 14 shared builds (965 s) and of its 65 tests, their own builds included (547 s), add up to 1,512 s.
The step has not been timed on 2 cores.
Most of the time of those builds went into the two tracker benches, whose coverage builds now split the model's functions (see Processor time under Continuous integration).

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 58 one-line faults across the units.
``dv/mutants/draw_mutants.py`` draws the lines once with ``shuf`` from a fixed random source, half of them in control logic, and gives each line the first operator of a fixed list that applies to it.
The table is committed before any run.
Later draws only add rows, and a row leaves the table only if it does not build or its line is gone.

The first draw gave M00 to M29 over every unit.
M05 left the table when the AGC's window rule replaced the per-block comparison on its line.
A second draw over the units that carry the gain to the tracker (``draw_mutants.py --count 2 --units wr_ingress wr_chan wr_ddc wr_trk --seed gain-path``) added M30 and M31, which ``trk_unit`` kills.
A third draw over the lines that two-antenna combining added or changed (``draw_mutants.py --count 16 --changed-since main`` over every unit but ``wr_vit``, whose only change was a renamed constant) added M32 to M47, and M33, M42 and M45 left the table when the combiner's unused busy flag and the reset of two frame fields that need none were taken out. The draw skips lines that an earlier draw took, so a line is drawn at most once.
A fourth draw over the lines that the node memory, the aided search and the tracker's later fixes added or changed (``draw_mutants.py --count 10 --units wr_node wr_fft wr_ctx wr_regs wr_acqbuf wr_trk --changed-since main --seed node-memory``) added M48 to M57, and a fifth over the two units that had no row from it (``--count 4 --units wr_node wr_ctx --seed node-memory-units``) added M58 to M61. New rows are numbered after the highest id ever drawn, so the ids of rows that left are not reused.
Of these, M56 and M60 survived and are proved equivalent (the cast of the shifted 1 is widened by its assignment, and the default of a flag is never loaded), and M51 survived and is waived by reading (``dv/mutants/waivers.txt``), which makes two waivers with M38. The other eleven were killed (``run_mutants.py --ids`` with the fourteen rows).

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
Named tests of one testbench share a build (see Test runner), so only the first of them compiles the mutated copy and the others relink it.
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
     - Fails the run until the row is taken out of the table.
   * - line gone
     - The old text no longer stands in the file.
     - Fails the run until the row is taken out of the table.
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

Where the line named by a row no longer reads the old text, the runner looks for the old text in the whole file and follows it when it stands there exactly once, with a note of the new line number.
Old text that stands on several lines is an error, because the row would be ambiguous.
Every row runs in CI, and ``MUTANT_UNITS`` picks the rows of some units for a run by hand.

The runner prints one line per mutant and a summary, and writes ``build/mutants/results.tsv``.
Each line gives the row's wall time and its processor time, which counts its builds, runs and proof, and the baseline prints the processor time of each test and of the whole baseline.
The output of each mutant's builds and runs is in ``build/mutants/<id>.log``.
The copy of a killed mutant keeps its run folders but not its builds.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A proof reads the design and the mutated copy with the same script and compares them at the smallest module whose outputs agree, with every output of that module compared.
The comment at the top of each ``.eqy`` file says what the proof shows and why that module is enough.
``make mutants-equiv`` runs the proofs one after the other with ``NPROC`` eqy jobs each, and ``MUTANT_PROOFS`` picks some of them.
A proof passes only when eqy ends with PASS, so a failed, undecided or broken partition fails it.

Two measures keep the proofs small without narrowing them.

* A RAM wrapper that the mutant does not touch is read as a black box on both sides (``read_slang --blackboxed-module wr_ram_2p``). The banks are the same instances in both designs, every input port of a bank is compared by name, and its read data enters both designs as the same free input. Mapping the two 1,024-word banks of ``wr_fft_lane`` into flops gave M41 over 2,000 partitions.
* Unpacked arrays that slang would infer as memories are read as plain registers (``read_slang --no-implicit-memories``) where the memory would map into a large write decoder. The metric arrays of ``wr_vit_acs`` mapped into about 15,000 write multiplexers, and partitioning M10 alone took minutes.

The table gives the wall-clock time of each proof pinned to one core (``taskset -c``), with the processor time that eqy reports in parentheses.
The machine ran other work at a load average of 22 to 45 on 8 cores, so a proof got a third of its core or less, and on an idle core the wall time would come close to the processor time.
The times before were measured with ``python3 dv/mutants/equiv/prove.py --jobs 1 <id>``, which ``make mutants-equiv`` runs, and the times after with ``make mutants-equiv NPROC=1 MUTANT_PROOFS="M41 M10"``.

.. list-table::
   :header-rows: 1
   :widths: 8 20 36 18 18

   * - Row
     - Module compared
     - Proof
     - Before
     - After
   * - M10
     - ``wr_vit_acs``
     - PDR from reset on the control registers, metric arrays read as registers
     - 758 s (227 s)
     - 194 s (59 s)
   * - M20
     - ``wr_ctx_record``
     - PDR from reset on the port and held flags, unchanged
     - 127 s (27 s)
     - unchanged
   * - M28
     - ``wr_ctx`` (through ``wr_ctx_ports``)
     - k-induction on the queue entries, unchanged
     - stopped after 1,650 s with 327 of 410 partitions proved
     - unchanged
   * - M41
     - ``wr_fft_lane``
     - Bank RAMs as black boxes
     - stopped after 1,648 s with 825 of 2,123 partitions proved
     - 212 s (25 s)

M28 remains the longest proof.
Its burst RAM partition, 32 words whose writes merge old and new data under a bit mask, took 668 s of the time above.
Three changes were tried on it and dropped.
PDR instead of k-induction on that partition timed out on one output after another and was stopped after five minutes.
Proving each word apart with SAT took 23 s of processor time per word.
Matching the write-stage decisions, which the words read, and amending them into the queue partition made the induction of the queue partition fail.
A black box of the settings RAM saves only its own two partitions and was not kept.

A run of ``make mutants NPROC=3`` pinned to three cores (``taskset -c 4,5,6``), with every proof from scratch as in CI, passed in 1,601 s at a load average of 21 to 38.
Its summary was ``38 killed, 0 survived, 2 waived, 4 equivalent (proved), 0 build error, 0 line gone, 0 time-out, 0 error``.
With three eqy jobs each, the proofs took 107 s for M10, 91 s for M20, 77 s for M41 and 1,088 s for M28 (716 s of processor time), whose partitions of the 32 burst RAM words and of the 32 control words took 720 s and 347 s.
M28's row ended 1,288 s after its start, so its proof set the length of the run.

CI therefore runs M28's tests but not its proof.
``make ci`` passes ``MUTANT_DEFER_PROOFS=M28`` (``CI_DEFERRED_PROOFS`` in the ``Makefile``) to the mutant step, which reports the row as ``proof deferred`` once its tests pass, prints a note that the run did not prove it, and does not fail on it.
``make mutants`` without that variable, and ``make mutants-equiv MUTANT_PROOFS=M28``, run the proof in full.
``make mutants-equiv MUTANT_PROOFS=M28 NPROC=2`` proved M28 equivalent in 1,058 s on commit 36371cf, whose ``wr_ctx`` is that of the final tree of this change, at a load average of about 20 on 8 cores.
The node memory's update port and the AID words changed ``wr_ctx`` and its port wrapper, and ``make mutants-equiv MUTANT_PROOFS=M28`` proved M28 equivalent again in 336 s on commit c03f903, whose ``wr_ctx`` is that of the present tree.
The proofs of M56 (1 s) and M60 (152 s) run in the CI mutant step.

The proofs of M10, M20 and M41 were checked against a fault that each must find.
A different one-line change to the mutated line, which is not equivalent, was applied to a scratch copy of the file and the proof was run on it.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Row
     - Change to the mutated line
     - Outcome
   * - M10
     - ``wr_vit_acs.sv`` line 147 to ``words_requested <= 9'd1;``
     - FAIL, the control partition is not equivalent.
   * - M20
     - ``wr_ctx_record.sv`` line 109 to ``out_valid <= 1'b1;``
     - FAIL, the control partition is not equivalent.
   * - M41
     - ``wr_fft_lane.sv`` line 46 to ``bank < 1``, which drops bank 1
     - eqy stops with an error while partitioning, on a read data wire of the banks that has no driver, so the proof does not pass.

Because the change on line 46 ends in an error rather than a failed partition, M41 was also run against ``.a_en (a_en[bank] || enable)`` on line 57, a port of the black box, and failed on the two partitions of that enable.
M28's proof is unchanged and was not run against such a fault.
Proofs and waivers
~~~~~~~~~~~~~~~~~~

In ``make mutants`` the 44 rows give 38 killed, 5 proved equivalent and 1 waived.
The last run of the whole table came before the proof of M46, so the rows of M38 and M46 were run again afterwards with ``run_mutants.py --ids M38 M46``.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Row
     - Outcome
     - Scope of the proof
   * - M10
     - equivalent
     - ``wr_vit_acs``
   * - M20
     - equivalent
     - ``wr_ctx_record``
   * - M28
     - equivalent
     - ``wr_ctx`` through the plain-port wrapper ``wr_ctx_ports``
   * - M41
     - equivalent
     - ``wr_fft_lane``
   * - M46
     - equivalent
     - ``wr_acqbuf`` through ``wr_acqbuf_ports``, with both rings as black boxes
   * - M38
     - waived
     - the bound it needs is proved by the formal proof ``chan``, the rest by reasoning

A proof runs at the smallest module that holds the mutated line.
When that module has interface ports, a wrapper in the proof folder gives it plain ports.
Memories too large to map into flops, such as the two rings of 24,576 words in ``wr_acqbuf``, are read as black boxes with ``read_slang --blackboxed-module``.
Both sides then hold the same instances, their read data are shared match points and their inputs are compared like every other net, so the proof still covers every operation on the memory.

A wrapper may also show an output the way its consumer takes it.
M46 sets ``lane1_read_hit_held`` in reset, so lane 1's read data can differ in the first cycle after reset, while ``rd_valid`` is low.
``wr_acqbuf_ports`` therefore gives lane 1's data as zero while ``rd_valid`` is low and puts ``rd_valid`` on the same port, which keeps the path from reset to the port in one partition.
The proof shows that the mutant differs from the design only where ``rd_valid`` is low.

M38 writes the due time of the next frame end in cycles without a frame end as well.
It would change an announcement only with four frames waiting, and the formal proof ``chan`` (``make formal``) shows by k-induction on the unmodified ``wr_chan`` that at most three frames wait.
The equivalence check drops assume and assert cells from its partitions, so it cannot take that bound as an assumption, and the step from the bound to equivalence rests on the reasoning in ``dv/mutants/waivers.txt``.

The properties of ``chan`` are concurrent assertions (``assert property`` with ``disable iff (!rst_n)``, one per slot of a generate loop where they concern each waiting frame) in ``rtl/wr_chan/wr_chan_due_props.sv``.
The proof reads that module as it stands.
It checks a concurrent assertion a cycle after it samples it, so its induction step of depth 2 goes from one cycle of ``wr_chan`` to the next, and it passes.
The simulation builds bind the same module into ``wr_chan`` through ``wr_chan_due_props_bind.sv``, in the testbenches of the ``chan_`` tests and in ``rtl/wr_top_sim.f``.
Every simulation of the channelizer therefore checks the proved properties on each clock edge out of reset.
The eight ``chan_`` tests pass with them (``make test TEST_FILTER="chan_%"``).
To see that they are live in the simulator, a scratch copy of ``a_remain`` that allows one cycle less than ``CHAN_FRAME_DELAY - 2`` was run in ``chan_same`` (``make run-chan_same``, copy not kept), and the test failed at cycle 2,377 on ``g_slot[0].a_remain``.
Of the top-level cases only ``top_registers`` was run with them bound (``make run-top_registers``, 4.8 million cycles), and it passed.
The others were not run with them, and ``make lint`` checks their file list.

The proof of M46 took 389 s of wall-clock time and 127 s of processor time with ``dv/mutants/equiv/prove.py --jobs 1 M46``, at a load of about 30 on eight cores, and ``make formal FORMAL=chan`` took 151 s at a load of about 22 with the concurrent assertions (417 s in a whole ``make formal`` beside a simulation build).
Neither was run on an idle core, so their times there are not measured.

Every proof must fail on a change of its line that is not equivalent.
These checks were run by hand on scratch copies that are not kept.

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - Proof
     - Scratch change
     - Result
   * - M46
     - Line 454 of ``wr_acqbuf.sv`` sets ``read_issued`` as well as the flag in reset, so ``rd_valid`` rises with the wrong lane 1 data.
     - Partition ``rd_lane1`` not equivalent (PDR, 5 s), proof FAIL.
   * - ``chan``
     - ``wr_chan.sv`` takes A's frame end regardless of the lane, so frame ends no longer wait for the B pass.
     - Induction fails on the slot assertions (``g_slot[3].a_passes`` with the concurrent assertions), proof UNKNOWN, which ``make formal`` counts as failed.

Continuous integration
----------------------

``.ci/run`` installs the system and Python packages that the checks need and runs ``make ci``.
It drops make's own failure lines, because each step has already reported its failures.
``make ci`` runs these steps in order and fails if any of them fails.
Every step runs even after an earlier one has failed, and the tests run last, so the last line of CI is the runner's summary ``N passed, N failed``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Step
     - Check
   * - ``lint``
     - Verilator ``-Wall`` and slang on both file lists and every testbench, one job per core.
   * - ``elab``
     - Elaboration checks of the shipped build.
   * - ``formal``
     - The declared proofs.
   * - ``mutants``
     - Every row of the mutant table, with the proofs of the survivors that have one.
   * - ``coverage``
     - Line and branch coverage of the unit tests, at least 90 % of lines and branches, and the checkers' cover properties.
   * - ``test``
     - Every declared test, each with exactly one verdict. Top-level cases that the coverage run held (none by default) are not run again, and their verdicts from that run count instead.

In a fresh clone every proof of a survivor runs in full, because there is no earlier proof to reuse.
A proof that cannot run, for example because eqy is missing, leaves its mutant a survivor and fails the step.
``MUTANT_ROOT`` moves the copies of the mutants out of ``build/mutants``.

After each step before the tests, ``make ci`` prints its run time (``ci: mutants took 300 s``).
The steps between lint and the tests are listed in ``CI_STEPS`` in the ``Makefile``.

Test runner
~~~~~~~~~~~

``make test`` hands every declared test with its time limit to ``dv/run_tests.py``, which runs up to one test per core.
Tests start in order of their time limits, longest first, so that the long top-level cases do not end up running alone at the end.
``TEST_FILTER`` picks tests by name, with ``%`` as a wildcard (``make test TEST_FILTER="top_% regs_map"``).
``TEST_RESULTS`` names a file into which the runner writes every verdict, one test a line, and ``make coverage`` writes ``build/coverage/results.tsv`` this way.
With ``TAKE_RESULTS`` set to such a file, the tests of ``TAKEN_TESTS`` that it holds are not run, and their verdicts count in the summary as if they had run, with the note ``verdict from`` and the file.
``make ci`` takes the verdicts of the top-level cases of ``COVERAGE_TOP_CASES`` this way, because they run there on the same harness, case and seed, only with coverage added and a longer time limit.
That list is empty by default, so ``make ci`` runs every test in ``make test``.
A failure there counts as a failure of ``make test`` too, and a test that the file does not hold runs as usual.
Every test must end with exactly one verdict, taken or run, and the runner fails a test that has none or more than one, even one on the known-issues list.

Tests that declare the same ``NAME_BUILD`` share one build folder, ``$(SIM_ROOT)/<build>/<variant>``.
Every top-level case declares ``tb_top``, because the harness is the same for all of them and only ``+case`` differs.
``make test`` therefore builds it once, and ``make coverage`` once more with coverage.
Tests that declare no build name but have the same testbench, sources, flags and simulator share the build of the first of them, such as ``ddc_tones`` for the eleven DDC tests.
The runner builds each shared folder once, first and with every core, while the other workers start on the unit tests, and it starts the tests of that folder once the build is done.
Those tests then run the binary as it stands (``make run-NAME SKIP_BUILD=1``) and never build again, because the default simulator relinks a folder on every build and removes the binary for a moment, so that a test starting beside such a build would find no binary.
If the shared build fails, each of its tests fails with that reason.

The runner prints the processor time (user plus system) of each build and test run beside its wall time, and the totals of the shared builds, the test builds and the runs before its summary line.
It reads them from ``wait4`` on the ``make`` it starts, so they hold every compiler, simulator and check that ``make`` waited for.
Compare these figures rather than wall times when other jobs share the machine.

The build of a test holds a lock on its folder (``flock``), so two builds never write into one folder at once, for example when you run ``make run-top_registers`` and ``make run-top_axi_error`` side by side.
A later build of an unchanged folder only checks it, which takes well under a second.
The default simulator relinks even an unchanged folder, so two ``make run-NAME`` of unit tests that share a build (``make run-ddc_tones`` and ``make run-ddc_nco``) can still find no binary for a moment when started side by side. Run such tests together through ``make test TEST_FILTER=...``.
Note that Verilator rebuilds the whole folder when its command line changes, the job count included.

Run time
~~~~~~~~

CI aims at half an hour, and a CI machine, which may have only 2 cores, may stop a run after 120 minutes.
The table gives runs of ``.ci/run`` on a clean clone with an empty ``HOME``.
Unless it says otherwise, a run restricted to 2 cores (``taskset -c 0,1``) ran while other jobs kept the other six cores busy and ended with every test passed.

* Before the release work, the tree took 5,122 s (85.4 minutes) on 2 cores, and 31.5 minutes on 8 free cores.
* The first release tree took 6,566 s (109.4 minutes) on 2 cores.
* The release tree took 5,368 s (89.5 minutes) on 2 cores, on commit 9c48957, which lacks only the sign-off targets and the harness's checks of the rest of an aborted burst, and 2,523 s (42.1 minutes) on 6 cores that it shared with an equivalence check on three of them, on commit 6bdf4ae, which has both.
* The tree with two-antenna combining (commit ff8e1dc) took 7 s for lint, 1 s for the elaboration checks, 21 s for the proofs and 416 s for the mutants on 6 shared cores, and its coverage step failed after 1,873 s, because two coverage builds passed the runner's 30-minute limit while each compiled a run-once file of coverage tables at -O2. The coverage builds now compile that code without optimisation (``tools/tools.mk``) and a shared build may take an hour (``dv/run_tests.py``). A 2-core run of the combining tree was started while the other six cores were loaded and stopped at the same build limit, so the tree has no 2-core time (see the known issues).
* The release 1.1 tree (commit c8c6c32), pinned to two cores while other work held the other six at a load of 8 to 12, took 15 s for lint, 1 s for the elaboration checks, 103 s for the proofs, 1,145 s for the mutants and 666 s for the coverage run. Its test step ran the top-level cases at 0.085 to 0.104 million cycles a second, and the run was stopped unfinished after 80 minutes, with 7 of the test step's 125 tests run and passed and about 24 top-level cases still to run. At that speed the top-level set alone, about 1.42 billion cycles with its reference runs, needs about two hours on two cores, so the tree does not fit the 120 minutes of a 2-core CI machine (see the known issues).

* The tree after the CI-time changes (commit 9dca734, with the tracker and combining fixes), pinned to two cores (``taskset -c 0,1``) while a script moved every other process to cores 2 to 7, which carried a load of about 4 to 12 from full-size runs, took 4,216 s (70.3 minutes) from its start to its last line: 8 s for lint, 0 s for the elaboration checks, 41 s for the proofs, 356 s for the mutants (M28's proof deferred) and 797 s for the coverage run, then about 50 minutes for the test step, which ended with ``130 passed, 1 failed``. The failure was ``top_host_actions``, whose case file ended at 0.070 s, before the end-of-run AGC check may apply after the case's reset at 0.045 s, so the harness failed the case file. The case now runs to 0.096 s and passed in 9.1 million cycles and 30 s of one core (commit 14e402d), which adds under a minute to the 2-core run. That final tree was not timed again on 2 cores. The top-level cases ran at 0.17 to 0.26 million cycles a second on the pinned cores, ``top_mixed_rates`` (126 million cycles, 491 s) the longest.
* The final tree (commit 14e402d), as a clean clone with an empty ``HOME`` on the eight cores of the same machine, unpinned, passed in 1,739 s with ``131 passed, 0 failed``: 4 s for lint, 1 s for the elaboration checks, 44 s for the proofs, 148 s for the mutants and 507 s for the coverage run.
* An earlier run of the same CI set (commit 14b7554) took 12 s for lint, 63 s for the proofs, 514 s for the mutants and 831 s for the coverage run, and was stopped in its test step after its mutant step had failed on a row whose line number no longer named one line (M31). The table now names the lines that every row moved to.

* The tree with the frequency memory and the tracker's later changes (commit 7ead973), pinned the same way while cores 2 to 7 ran a layout, synthesis and full-size cases, took 5,633 s (93.9 minutes) with ``148 passed, 0 failed``: 8 s for lint, 0 s for the elaboration checks, 50 s for the proofs, 751 s for the mutants, 1,088 s for the coverage run and 3,736 s for the tests and the installs. That is past the 90 minutes that CI aims at on 2 cores. An earlier run, on commit 52f11d7, was stopped after its mutant step reported a row whose line had moved (M31), which commit 7ead973 renumbered.

Four changes took the top-level set and the mutant step down, without dropping a check:

* The builds of ``tb_top`` and ``tb_top_full`` are trained with GCC's profile-guided optimisation (``tools/README.rst``), which took 24 to 32 % off the processor time of the cases measured.
* Four top-level cases whose features CI cases also run, 3.64 s of air with the reference run of ``top_isolation``, moved to ``make test-top-regress`` (Verification plan, Tests), which leaves about 14.1 s of air in CI.
* The mutant step runs M28's tests but leaves its proof of about 1,100 s of one core to ``make mutants-equiv`` (see Equivalence proofs).
* ``top_capacity_combined`` ends 0.06 s earlier, now that the end-of-run AGC check waits for the settling that the input allows instead of the case's own margin.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - Step
     - 2 cores, before
     - 2 cores, first release tree
     - 2 cores, release tree
     - 6 cores, release tree
     - Make target
   * - Lint
     - 8 s
     - 9 s
     - 8 s
     - 5 s
     - ``make lint``
   * - Elaboration checks
     - 1 s
     - 1 s
     - 1 s
     - 0 s
     - ``make elab``
   * - Proofs
     - 15 s
     - 13 s
     - 17 s
     - 11 s
     - ``make formal``
   * - Mutants, with all three proofs from scratch
     - 692 s
     - 692 s
     - 687 s
     - 346 s
     - ``make mutants``
   * - Coverage
     - 1,422 s
     - 1,901 s
     - 1,095 s
     - 664 s
     - ``make coverage``
   * - Tests
     - about 2,980 s
     - about 3,930 s
     - about 3,550 s
     - about 1,490 s
     - ``make test``

Three changes took the release tree from 109.4 to 89.5 minutes on 2 cores without dropping a check.
The coverage run leaves out the statistical lane and search tests, whose lines and branches shorter tests reach (see Repeated trials), which took the coverage step from 1,901 s to 899 s in a 2-core run of that change alone (5,554 s in all).
The top-level builds take ``-O3`` and link-time optimisation (see Full-size top-level runs), which took the summed run time of the top-level cases in ``make test`` from 6,637 s to 5,593 s.
The test runner builds each shared folder once and no longer rebuilds it before each of its tests, which removed a race in which a test found no binary.
The coverage step's 1,095 s in the last 2-core run, against 899 s in the run before, is the spread of a shared machine, because its builds and tests did not change.

On 2 cores the longest tests were ``top_isolation`` (720 s, 72.4 million cycles and its reference run), ``top_mixed_rates`` (647 s, 126 million cycles) and ``top_reset_traffic`` (410 s).
The coverage run holds no top-level case and no test of the lane bench, so its longest chain is no longer the coverage build of ``tb_top`` and its four cases (see Top-level cases), and ``make test`` runs those four cases on its own build of ``tb_top``.
Taking the verdicts of the unit tests from the coverage run would save several minutes more on 2 cores, but those tests would then run in CI only on Verilator, not in the four-state default simulator.

Processor time
^^^^^^^^^^^^^^

Wall time on 2 cores is roughly the processor time of the whole run over two, plus the tail in which one core waits for the other, so the parts are compared by processor time (user plus system).
The table gives the parts that were measured on commit 7874466, before and after the changes listed below.
The runs were pinned to cores 2 and 3 (``taskset``), which other jobs also used at times, and the same build gave figures up to about 10 % apart between runs.
The figures come from the runners' own reports (see Test runner and Running) and from ``/usr/bin/time`` around the make command.
SciPy was missing in the coverage run before the changes, so the checks of the nine ``chan`` tests stopped at their import once the simulations had run, and the runs after held those checks.

.. list-table::
   :header-rows: 1
   :widths: 34 13 13 40

   * - Part
     - Before
     - After
     - Command
   * - Coverage step
     - 1,892 s
     - 669 s
     - ``make coverage NPROC=2`` before, ``make coverage NPROC=1`` after
   * - Its shared builds
     - 1,412 s
     - 267 s
     - the same runs
   * - Its test builds and runs
     - 478 s
     - 401 s
     - the same runs
   * - Coverage build of ``trk_unit``
     - 492 s
     - 31 s
     - the same runs
   * - Coverage build of ``trk_combine``
     - 533 s
     - 37 s
     - the same runs
   * - Builds of the 120 unit tests in ``make test``
     - 327 s
     - 109 s
     - ``make build-NAME`` of every unit test in turn
   * - Mutant step
     - 1,410 s
     - 1,090 s
     - ``make mutants NPROC=1 MUTANT_DEFER_PROOFS=M28``
   * - Its baseline
     - 286 s
     - 187 s
     - the same runs
   * - Its seven rows with a proof
     - 663 s
     - 540 s
     - the same runs, of which the row of ``M60`` took 333 s and 327 s
   * - Build of ``tb_top`` with its profile training
     - 237 s
     - unchanged
     - ``make build-top_registers BUILD_JOBS=2``

These changes make up the difference:

* The coverage builds split the model's functions at 3,000 statements (``tools/README.rst``). GCC had spent most of the time of the two tracker builds on the files that hold their two largest functions, of about 10,000 and 12,000 lines. Every one of the 90 tests of the step wrote the same ``coverage.dat``, byte for byte, on the split builds, and the report gave the same 5,228 of 5,247 lines, 2,064 of 2,100 branch arms and 49 of 49 checker cover properties. The runs of the four tests on the tracker builds took 206 s against 177 s in these two runs, and 89 s against 87 s for ``trk_long`` alone on a core of its own, so most of that difference is the spread of the machine.
* ``make test`` and ``make mutants`` share one build among the tests of the same testbench, sources, flags and simulator, as ``make coverage`` did already (see Test runner). The 120 unit tests then need 27 builds, and the others only relink.
* The test runner starts the shared builds whose tests have the longest time limits first, so ``tb_top`` and the coverage builds of the long unit tests no longer wait behind short builds.
* Coverage builds compile through ccache, which ``.ci/run`` installs (``tools/README.rst``). The runtime library files, and the model files of benches that share their RTL, such as the two builds of ``tb_search``, were compiled once, and 106 of the 204 compiles of the run came from the cache. Without it the coverage step took 940 s, with 440 s of shared builds, of which 43 s and 41 s for the two tracker builds. Each of the 90 tests again wrote the same ``coverage.dat`` as before the changes.

Both mutant runs gave the same verdict and detail for every one of the 58 rows.
Together the changes take about 1,760 s off the processor time of a CI run: 1,223 s from the coverage step, 320 s from the mutant step and 218 s from the unit builds of the test step.
The top-level cases, which take most of the test step, were not measured again, and their build, harness and training are unchanged.
A clean-clone ``.ci/run`` of commit a9420c2, which holds these changes with the register fixes, the commit handshake and their tests, pinned to two cores (``taskset -c 0,1``) while a script moved every other process to cores 2 to 7, which ran layouts, netlist runs and full-size cases, took 4,689 s (78.2 minutes): 9 s for lint, 0 s for the elaboration checks, 76 s for the proofs, 600 s for the mutants, 388 s for the coverage run and 3,616 s for the tests and the installs.
It ended with ``160 passed, 0 failed`` but exited with status 2, because the coverage step failed on three new cover points of the test plan (``byte_offsets``, ``commit_series`` and ``commit_wait_states``) that only top-level cases reach and that the plan did not yet list as measured outside the coverage run.
Commit 30adc17 lists them and names ``commit_wait_states`` in the two COMMIT cases' ``expect_cover`` lines, and ``make coverage`` and those two cases passed on it.
A clean-clone ``.ci/run`` of commit e0629f5 on all eight cores, unpinned, took 1,561 s and ended with ``160 passed, 0 failed``, with the proofs, the mutants and the coverage step passed, but exited with status 2 on its lint step, which refused the power-up counter that the two-port SRAM model had gained for its collision check.
Commit 1075fd4 waives that counter in ``rtl/lint_waivers.vlt``, as it does the RAM wrapper checker's, and ``make lint`` passed on it.

On a later machine of the same kind the model ran a half to a third as fast per core: ``top_node_memory`` took 834 s for 76.4 million cycles (0.092 million cycles a second) and ``top_mixed_rates`` 1,318 s for 126 million, each on a core of its own, against 0.17 to 0.26 million cycles a second in the 2-core runs above, and ``speed.case`` took 57.7 s on an idle core against 18.6 s of processor time on the earlier tree of the measurement in Full-size top-level runs.
On that machine two clean-clone runs of commit 97544e2, which differs from commit e0629f5 only in the lint waiver, in documents and in the install of NumPy and SciPy, gave:

* Pinned to cores 0 and 1 with the other six cores idle, 14 s for lint, 0 s for the elaboration checks, 110 s for the proofs, 1,014 s for the mutants and 633 s for the coverage run. The run was stopped at 120 minutes (7,213 s) in its test step, with 20 of the step's 160 tests run and passed, the longest top-level cases among them. Scaled by the times of the other run, the rest of the step needed about 45 minutes more, about 2.7 hours in all, against the 90 minutes that CI aims at on 2 cores.
* Pinned to cores 2 to 7, with ``PATH`` holding only the system's directories so that ``python3`` was the system's Python, whose pip refuses to install, and with its first 47 minutes beside a 2-core run, it took NumPy and SciPy from Debian's packages and passed in 4,508 s with ``160 passed, 0 failed``. Its test step took 17,940 s of processor time for its runs and 867 s for its builds.

Full-size top-level runs
------------------------

``make test-top-full`` runs the cases of ``TOP_FULL_CASES`` in ``dv/top/test.mk`` on a build of their own, ``build/sim/tb_top_full/verilator``.
That build compiles the same file list, checkers, harness and options as the CI build of ``tb_top``, and differs only in that ``TOP_FULL_THREADS`` sets Verilator's ``--threads`` (1 unless you give it).
Both builds are listed in ``SIM_FAST_BUILDS`` and take Verilator's ``-O3``, the C++ at ``-O3`` and link-time optimisation, while every other build keeps the C++ at ``-O2`` (``tools/README.rst`` gives the options).
They keep ``--assert``, ``--x-assign unique`` and ``--x-initial unique``, because a faster setting would drop checks or stop the runs from starting in a random state.
Both are also trained with GCC's profile-guided optimisation on ``speed.case`` before their final compile (``SIM_PGO_BUILDS``, described in ``tools/README.rst``), which took about a quarter to a third off the processor time of the top-level cases measured and left their logs unchanged.

``top_rates_full`` is the longest run, because its two 31.25 symbols/s bursts take 11.7 s of air, which is about 0.96 billion cycles.
At about 0.17 million cycles per second of processor time it needs about 95 minutes of a whole core, and far longer when the machine is shared.
On the release RTL, ``top_rates_full`` passed in 959.6 million cycles and 6,059 s (0.16 million cycles a second) beside three other cases on a machine shared with other jobs.
On the combining RTL the thirteen cases ran up to five at a time while other jobs kept a load of 10 to 55 on the machine's 8 cores.
``top_rates_full`` passed in 12,742 s, 0.075 million cycles a second over the whole run, with its priority raised by ``nice``.
The other cases ran at 0.01 to 0.15 million cycles a second as the load changed, and Full-size runs on the combining RTL in the Verification plan gives each result and wall time.
The time limits of ``dv/top/test.mk`` end a run that is slower than 0.05 million cycles a second, so those runs took ``TIMEOUT_SCALE`` of 2 to 4.

Linux's autogroup scheduling gives all the processes started from one shell a single share of the processor, so runs started side by side from one shell split that share, and ``nice`` only ranks them against each other.
On a shared machine, start each long run with ``setsid`` (for example ``setsid make FULL=1 run-top_rates_full``) to give it a share of its own.

``make top-speed`` runs ``dv/tests/cases/speed.case`` (all 32 channels searching noise for 50 ms of air) on both builds and prints their speed in million cycles per second of wall time and of processor time.
Build both first with ``make build-top_one_burst`` and ``make FULL=1 build-top_rates_full``.
Compare the processor-time figures when other jobs share the machine.

The figures below are processor seconds of builds that ran side by side while other jobs kept every core busy (about 0.155 to 0.160 million cycles per processor-second before and 0.180 to 0.185 after on the longer cases).

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Options of ``tb_top``
     - Build, 2 jobs
     - ``speed.case``
     - ``top_one_burst``
     - ``top_isolation``
   * - Verilator's default optimisation, C++ ``-O2`` (before)
     - 81 s
     - 28.3 s
     - 243 s
     - 929 s
   * - Verilator ``-O3``, C++ ``-O3`` and link-time optimisation (now)
     - 104 s
     - 23.0 s
     - 210 s
     - 806 s

``top_registers``, ``top_one_burst``, ``top_global_settings`` and ``top_isolation`` gave the same cycle counts and the same logs, apart from wall-time figures, on both builds.
Link-time optimisation is the only option that lets the model inline the runtime's assertion-control lookup, which every bound checker calls on each evaluation, but ``-O3`` does most of the work.
The coverage build keeps ``-O2``, because its link with link-time optimisation took longer than the four top-level cases that ``make coverage`` then held could win back.

Two other steps were tried by hand and are not used:

* With ``TOP_FULL_THREADS=3`` the model of ``top_one_burst`` did not reach 65,536 cycles in two minutes of wall time on the loaded machine, where one thread ran about 2 million. Each evaluation waits for all three threads, which on busy cores probably costs more than the threads save. Measure it again on an idle machine before you turn it on.
* GCC's profile-guided optimisation, trained on ``speed.case`` on top of link-time optimisation, took 18.6 s of processor time on the same case against 23.0 s, but needs two builds and a training run, and it was measured only on its own training case.

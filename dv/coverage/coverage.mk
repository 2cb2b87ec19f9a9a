# Line, branch and cover point coverage of the shipped RTL

COVERAGE_DIR ?= build/coverage
COVERAGE_MIN ?= 90
COVERAGE_JOBS ?= $(NPROC)

# Builds with coverage run about half as fast, and the tests run side by side
COVERAGE_TIME_SCALE ?= 3

# Top-level cases to add to the unit tests, none by default. The coverage build of tb_top takes 13 to
# 17 minutes on 2 cores before its first case can start, so the top-level cases run and count their
# plan cover points in make test only.
COVERAGE_TOP_CASES ?=

# Statistical lane and search tests repeat trials on lines and branches that
# shorter tests reach: the run without them gives the same line, branch and
# checker cover figures. They still run, and pass or fail, in make test.
COVERAGE_REPEATS ?= lane_ber lane_r1 lane_r1_late lane_estimates lane_estimates_ddc lane_gain_steps \
                    search_false search_detect search_strong search_rates search_false_rate0 search_detect_rate0

# Unit tests whose every line, branch and checker cover point the rest of the run reaches, as
# found by merging the per-test data of one make coverage run without each. Each takes 10 s or
# more in that run, and together they took about 1,130 s of its build and run time. They still
# run, and pass or fail, in make test.
COVERAGE_REACHED ?= trk_combine_switch trk_combine_antiphase trk_combine_absent trk_combine_dead trk_unit \
                    tsrch_unit tsrch_lanes_full tsrch_lanes_shift tsrch_lanes_dead search_agc \
                    ctx_random ctx_early_end ddc_tones regs_late_results \
                    fsync_frame_cells vit_decode_cells wrappers

# Unit tests left out for their coverage build, about 10 minutes on 2 cores for the lane bench, which
# lane_lock alone used. The only code that lane_lock alone reached, the positive saturation of the
# combined prompt in wr_trk_join, it reached with the random start value of a sum that no channel
# used. They still run, and pass or fail, in make test.
COVERAGE_SLOW_BUILDS ?= lane_lock

COVERAGE_TESTS = $(filter-out top_% $(COVERAGE_REPEATS) $(COVERAGE_REACHED) $(COVERAGE_SLOW_BUILDS),$(TESTS)) \
                 $(COVERAGE_TOP_CASES)

# Verdicts of the coverage run, and the tests that make test runs on Verilator too, whose verdicts CI takes from it
COVERAGE_RESULTS = $(COVERAGE_DIR)/results.tsv
COVERAGE_SHARED  = $(foreach test,$(COVERAGE_TESTS),$(if $(filter verilator,$($(test)_SIM)),$(test)))

.PHONY: coverage coverage-report

# Run the tests, then judge their data even after a failure.
# The known-issues list does not apply, so a listed test that fails also fails coverage.
coverage:
	@rm -rf $(COVERAGE_DIR)/run $(COVERAGE_RESULTS)
	@status=0; \
	$(MAKE) --no-print-directory test SIM=verilator COVERAGE=1 NPROC=$(COVERAGE_JOBS) \
		SIM_ROOT=$(COVERAGE_DIR)/sim RUN_ROOT=$(COVERAGE_DIR)/run TIMEOUT_SCALE=$(COVERAGE_TIME_SCALE) \
		KNOWN_ISSUES=/dev/null TEST_RESULTS=$(COVERAGE_RESULTS) TEST_FILTER="$(COVERAGE_TESTS)" || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

# The report again from the data of the last run
coverage-report:
	@python3 dv/coverage/coverage.py --out $(COVERAGE_DIR) --least $(COVERAGE_MIN) $(COVERAGE_TESTS)

# Line, branch and cover point coverage of the shipped RTL

COVERAGE_DIR ?= build/coverage
COVERAGE_MIN ?= 90
COVERAGE_JOBS ?= $(NPROC)
COVERAGE_BUILD_JOBS ?= 0

# Builds with coverage run about half as fast, and the tests run side by side
COVERAGE_TIME_SCALE ?= 3

# Top-level cases of the coverage run, which share one build of tb_top
COVERAGE_TOP_CASES ?= top_registers top_axi_error top_burst_abort top_host_actions

COVERAGE_RUN = python3 dv/coverage/coverage.py --makefile $(firstword $(MAKEFILE_LIST)) \
	--least $(COVERAGE_MIN) --time-scale $(COVERAGE_TIME_SCALE) --jobs $(COVERAGE_JOBS) \
	--build-jobs $(COVERAGE_BUILD_JOBS) --top-cases "$(COVERAGE_TOP_CASES)" --out $(COVERAGE_DIR)

.PHONY: coverage coverage-report coverage-tests
coverage:
	@$(COVERAGE_RUN)

# The report again from the data of the last run
coverage-report:
	@$(COVERAGE_RUN) --no-run

# One line a test for the coverage runner: the fields of its declaration, separated by tabs
coverage_tab := $(subst x,	,x)

coverage-tests:
	$(if $(filter 1,$(COVERAGE)),,$(error coverage-tests needs SIM=verilator COVERAGE=1))
	$(info run options$(coverage_tab)$(SIM_RUN_OPTIONS))
	$(foreach test,$(TESTS),$(info test$(coverage_tab)$(test)$(coverage_tab)$($(test)_TOP)$(coverage_tab)$($(test)_F)$(coverage_tab)$($(test)_CPP)$(coverage_tab)$($(test)_FLAGS)$(coverage_tab)$($(test)_CFLAGS)$(coverage_tab)$($(test)_ARGS)$(coverage_tab)$($(test)_POST)$(coverage_tab)$(call test_timeout,$(test))$(coverage_tab)$(call sim_binary,$(test))))
	@true

# Wallowa-RX build

SHELL := /bin/bash
ROOT  := $(abspath $(dir $(firstword $(MAKEFILE_LIST))))
.DEFAULT_GOAL := help

# Design
TOP          := wr_top
SHIPPED_LIST := rtl/wr_top.f
SIM_LIST     := rtl/wr_top_sim.f
SDC          := syn/wr_top.sdc
LINT_BUILDS  := shipped sim
LINT_LIST_shipped := $(SHIPPED_LIST)
LINT_LIST_sim     := $(SIM_LIST)

# Build and run folders
SIM_ROOT := build/sim
RUN_ROOT := build/run

# Tests
# A check command reads its run folder from $(RUN_DIR), which the shell expands when the check runs.
RUN_DIR      := $${RUN_DIR}
TEST_TIMEOUT := 300
TESTS        :=
include $(sort $(wildcard dv/*/test.mk dv/*/*/test.mk))
TIMEOUT_SCALE ?= 1
test_timeout = $(shell echo $$(( $(or $($(1)_TIMEOUT),$(TEST_TIMEOUT)) * $(TIMEOUT_SCALE) )))

include tools/tools.mk
include syn/signoff.mk
include formal/formal.mk
include dv/coverage/coverage.mk
include dv/mutants/mutants.mk

# Tests with the same testbench, sources, flags and simulator share one build, named after the first test.
# The default simulator relinks a folder on every build and removes the binary for a moment, so the test
# runner makes each shared build once, before any of its tests starts.
build_key   = $(subst $(space),|,$(strip $($(1)_TOP) $($(1)_F) $($(1)_CPP) $($(1)_FLAGS) $($(1)_CFLAGS) \
	$($(1)_SIM) $($(1)_THREADS)))
BUILD_KEYS  := $(foreach test,$(TESTS),$(call build_key,$(test)))
BUILD_PAIRS := $(join $(addsuffix @,$(BUILD_KEYS)),$(TESTS))
first_alike  = $(patsubst $(1)@%,%,$(firstword $(filter $(1)@%,$(BUILD_PAIRS))))
$(foreach test,$(TESTS),$(if $($(test)_BUILD),,$(if $(word 2,$(filter $(call build_key,$(test)),$(BUILD_KEYS))),\
	$(eval $(test)_BUILD := $(call first_alike,$(call build_key,$(test)))))))

.PHONY: help ci lint lint-rtl lint-tests test list-tests clean

help:
	@echo "make lint         Verilator -Wall and slang on the shipped and simulation builds, and the testbenches"
	@echo "make test         every test, through dv/run_tests.py (SIM=verilator for Verilator, TEST_FILTER=\"top_%\" for some)"
	@echo "make elab         elaboration checks of the shipped build"
	@echo "make ci           lint, elab, formal, mutants, coverage and test"
	@echo "make build-NAME   build one test"
	@echo "make run-NAME     build and run one test in $(RUN_ROOT)/NAME"
	@echo "make list-tests   the declared tests"
	@echo "make synth        synthesis of $(TOP)"
	@echo "make pnr          place and route (DESIGN=$(TOP) or a unit, with DESIGN_LIST)"
	@echo "make equiv        prove the synthesized netlist equal to the RTL"
	@echo "make drc          KLayout DRC of a routed GDS (DESIGN=$(TOP) or a unit), violations by rule"
	@echo "make lvs          KLayout LVS of a routed GDS against the netlist of its DEF"
	@echo "make gls-routed   reset check and top_registers on the routed netlist of $(TOP)"
	@echo "make coverage     line and branch coverage of the unit tests under Verilator"
	@echo "make formal       the declared proofs"
	@echo "make mutants      the mutant table against its tests (MUTANT_UNITS=\"dma regs\" for some units)"
	@echo "Tests: $(TESTS)"

# Continuous integration
# Every step runs even after a failure, and the tests run last, so that their summary is the last line.
# The tests take the verdicts of any top-level cases that the coverage run chose (COVERAGE_TOP_CASES, none
# by default) instead of running them again.
CI_STEPS := elab formal mutants coverage

# The proof of M28 takes about 1,100 s on one core, so CI runs its tests but leaves its proof to
# make mutants-equiv, which the verification flow document lists with its last result.
CI_DEFERRED_PROOFS := M28

ci:
	@status=0; \
	for step in lint $(CI_STEPS); do \
		start=$$(date +%s); \
		if [ $$step = lint ]; then \
			$(MAKE) --no-print-directory -k -j $(NPROC) --output-sync=target lint || status=1; \
		else \
			$(MAKE) --no-print-directory $$step MUTANT_DEFER_PROOFS="$(CI_DEFERRED_PROOFS)" || status=1; \
		fi; \
		echo "ci: $$step took $$(( $$(date +%s) - start )) s"; \
	done; \
	$(MAKE) --no-print-directory test \
		$(if $(and $(filter coverage,$(CI_STEPS)),$(strip $(COVERAGE_SHARED))),TAKE_RESULTS=$(COVERAGE_RESULTS) TAKEN_TESTS="$(COVERAGE_SHARED)") \
		|| status=1; \
	exit $$status

lint: lint-rtl lint-tests

lint-rtl: $(addprefix lint-verilator-,$(LINT_BUILDS)) $(addprefix lint-slang-,$(LINT_BUILDS))

# Lint each testbench once, with the first test that names its file list
first_test_of = $(firstword $(foreach test,$(TESTS),$(if $(filter $(1),$($(test)_F)),$(test))))
LINT_TESTS    := $(foreach list,$(sort $(foreach test,$(TESTS),$($(test)_F))),$(call first_test_of,$(list)))

lint-tests: $(addprefix lint-test-,$(LINT_TESTS))

# Tests that make test runs, such as TEST_FILTER="top_% regs_map"
TEST_FILTER ?= %
TEST_NAMES   = $(filter $(TEST_FILTER),$(TESTS))
KNOWN_ISSUES ?= dv/known_issues.txt

# Each test goes to the runner as NAME:TIME_LIMIT, with :BUILD for a shared build. A build is
# shared when another test names it, which includes the test whose own folder others borrow.
SHARED_BUILDS = $(sort $(foreach test,$(TESTS),$($(test)_BUILD)))
# The runner writes its verdicts to TEST_RESULTS if given, and takes those of TAKEN_TESTS from TAKE_RESULTS of an earlier run.
test:
	@test -n "$(TEST_NAMES)" || { echo "error: no test matches $(TEST_FILTER)"; exit 1; }
	@python3 dv/run_tests.py --sim $(SIM) --jobs $(NPROC) \
		--known-issues $(KNOWN_ISSUES) --run-root $(RUN_ROOT) \
		$(if $(TEST_RESULTS),--results $(TEST_RESULTS)) \
		$(if $(TAKE_RESULTS),--take $(TAKE_RESULTS) --taken $(subst $(space),$(comma),$(strip $(TAKEN_TESTS)))) \
		$(foreach test,$(TEST_NAMES),$(test):$(call test_timeout,$(test))$(if $(filter $(call test_build,$(test)),$(SHARED_BUILDS)),:$(call test_build,$(test))))

list-tests:
	@$(foreach test,$(TESTS),echo "$(test) $($(test)_TOP) $($(test)_F) $(call test_timeout,$(test))";)

clean:
	rm -rf build

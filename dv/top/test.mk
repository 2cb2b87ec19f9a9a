# Top-level tests
#
# Every test runs tb_top on one case file from dv/tests/cases. The CI set uses
# reduced versions of the isolation and capacity targets and leaves the
# 128-byte payloads to the full set; FULL=1 (or make test-top-full) adds the
# full-size runs. Time limits allow 0.1 million cycles a second.

TOP_CPP := dv/top/tb_top.cpp dv/top/case_file.cpp dv/common/wr_air.cpp dv/common/wr_burst.cpp \
           dv/common/wr_bfm.cpp dv/common/wr_model.cpp dv/common/wr_node_model.cpp

# The default simulator runs the whole chain with every checker bound at about
# 10,000 cycles a second, thirty times slower than Verilator, so these runs use
# Verilator.

# The shared builds of tb_top run about a billion cycles in CI, so they take the faster C++ options
SIM_FAST_BUILDS += tb_top tb_top_full

# Both are trained on every channel searching noise, which took the processor time of the cases
# with bursts down by about a third
SIM_PGO_BUILDS += tb_top tb_top_full
SIM_PGO_CASE   := $(ROOT)/dv/tests/cases/speed.case

# $(1): case name, $(2): time limit in seconds
define top_test
TESTS += top_$(1)
top_$(1)_SIM     := verilator
top_$(1)_TOP     := tb_top
top_$(1)_BUILD   := tb_top
top_$(1)_F       := dv/top/tb_top.f
top_$(1)_CPP     := $(TOP_CPP)
top_$(1)_CFLAGS  := -I$(ROOT)/dv/top
top_$(1)_ARGS    := +seed=1 +case=$(ROOT)/dv/tests/cases/$(1).case
# Twice the case's own limit, so that a loaded machine does not end a run that is only slow
top_$(1)_TIMEOUT := $(shell echo $$(( $(2) * 2 )))
endef

TOP_CI_CASES := registers:300 back_to_back:750 corners:500 \
                strong_bursts:480 adjacent:460 dc_edges:460 disable_busy:510 commit_idle:300 \
                ring_full_pps:570 ring_move:440 axi_error:300 capacity:580 reset_traffic:860 \
                global_settings:700 agc_interferer:600 mixed_rates:1260 \
                combined:500 pairing:520 antenna_commits:500 reset_two_streams:560 \
                isolation_antenna:460 capacity_combined:600 antenna_levels:480 node_window:200 \
                node_memory:1100 byte_offsets:60 commit_pair_aborts:60 commit_then_abort:60 \
                commit_aborts_busy:200 pps_reset:60

# Cases whose every feature and corner a CI case also runs, kept out of CI for its time on 2 cores
# and run by make test-top-regress on the CI build: one burst (every case with bursts), a burst on
# each of the 32 channels (top_capacity), the single-antenna isolation run (top_isolation_antenna,
# with an abort while a frame decodes in top_disable_busy) and a reset at a random time
# (top_reset_traffic and top_reset_two_streams)
TOP_REGRESS_CASES := one_burst:450 all_channels:480 isolation:780 reset_random:740
TOP_FULL_CASES := payload_lengths:2000 capacity_full:4020 isolation_full:2060 rates_full:9600 \
                  slow_states:2100 drain_race:2400 slow_reset:1700 abort_rest:420 \
                  dead_b_gain:1000 strong_antenna:560 isolation_antenna_full:1400 capacity_combined_full:1500 \
                  combine_span:500 strong_slow:4900

# The full-size cases run on a build of their own, which can take model threads
# (TOP_FULL_THREADS). It compiles the same sources with the same checks and
# options as the CI build.
TOP_FULL_THREADS ?= 1

# $(1): case name
define top_full_build
top_$(1)_BUILD   := tb_top_full
top_$(1)_THREADS := $(TOP_FULL_THREADS)
endef

$(foreach item,$(TOP_CI_CASES),$(eval $(call top_test,$(word 1,$(subst :, ,$(item))),$(word 2,$(subst :, ,$(item))))))

TOP_REGRESS_NAMES := $(foreach item,$(TOP_REGRESS_CASES),top_$(word 1,$(subst :, ,$(item))))
ifneq ($(filter 1,$(FULL) $(REGRESS))$(filter $(addprefix %,$(TOP_REGRESS_NAMES)),$(MAKECMDGOALS)),)
$(foreach item,$(TOP_REGRESS_CASES),$(eval $(call top_test,$(word 1,$(subst :, ,$(item))),$(word 2,$(subst :, ,$(item))))))
endif

ifeq ($(FULL),1)
$(foreach item,$(TOP_FULL_CASES),$(eval $(call top_test,$(word 1,$(subst :, ,$(item))),$(word 2,$(subst :, ,$(item))))))
$(foreach item,$(TOP_FULL_CASES),$(eval $(call top_full_build,$(word 1,$(subst :, ,$(item))))))
endif

# The aided runs take release cases with aiding on every channel and AID_FREQ at the carrier of
# each channel's first burst (+aid_all=1); make test-top-aided runs them.
TOP_AIDED_CASES := back_to_back:750 corners:500 strong_bursts:480 mixed_rates:1260 isolation_antenna:460 \
                   capacity_combined:600
TOP_AIDED_NAMES := $(foreach item,$(TOP_AIDED_CASES),top_aided_$(word 1,$(subst :, ,$(item))))

# $(1): case name, $(2): time limit in seconds
define top_aided_test
TESTS += top_aided_$(1)
top_aided_$(1)_SIM     := verilator
top_aided_$(1)_TOP     := tb_top
top_aided_$(1)_BUILD   := tb_top
top_aided_$(1)_F       := dv/top/tb_top.f
top_aided_$(1)_CPP     := $(TOP_CPP)
top_aided_$(1)_CFLAGS  := -I$(ROOT)/dv/top
top_aided_$(1)_ARGS    := +seed=1 +aid_all=1 +case=$(ROOT)/dv/tests/cases/$(1).case
top_aided_$(1)_TIMEOUT := $(shell echo $$(( $(2) * 2 )))
endef

ifneq ($(filter 1,$(FULL) $(AIDED))$(filter $(addprefix %,$(TOP_AIDED_NAMES)),$(MAKECMDGOALS)),)
$(foreach item,$(TOP_AIDED_CASES),$(eval $(call top_aided_test,$(word 1,$(subst :, ,$(item))),$(word 2,$(subst :, ,$(item))))))
endif

.PHONY: test-top-aided
test-top-aided:
	@$(MAKE) --no-print-directory test AIDED=1 TEST_FILTER="$(TOP_AIDED_NAMES)"

.PHONY: test-top-regress
test-top-regress:
	@$(MAKE) --no-print-directory test REGRESS=1 TEST_FILTER="$(TOP_REGRESS_NAMES)"

.PHONY: test-top-full
test-top-full:
	@$(MAKE) --no-print-directory test FULL=1 \
		TEST_FILTER="$(foreach item,$(TOP_FULL_CASES),top_$(word 1,$(subst :, ,$(item))))"

# Speed of the CI and full-size builds on one short case, in million cycles per
# second of wall time and of processor time. Processor time is the figure to
# compare on a loaded machine. The target runs the builds as they are, because
# a build with another job count would start again from scratch.
TOP_SPEED_CASE := $(ROOT)/dv/tests/cases/speed.case

.PHONY: top-speed
top-speed:
	@for build in tb_top tb_top_full; do \
		test -x $(SIM_ROOT)/$$build/verilator/Vtb_top || { \
			echo "error: no $$build build; run make build-top_one_burst and make FULL=1 build-top_rates_full"; exit 1; }; \
		mkdir -p $(RUN_ROOT)/speed_$$build && cd $(RUN_ROOT)/speed_$$build || exit 1; \
		echo "run $(TOP_SPEED_CASE) on $$build"; \
		TIMEFORMAT="%R %U %S"; \
		{ time $(ROOT)/$(SIM_ROOT)/$$build/verilator/Vtb_top $(SIM_RUN_OPTIONS) +seed=1 \
			+case=$(TOP_SPEED_CASE) > sim.log 2>&1; } 2> time.txt; \
		grep -q '^PASS' sim.log || { tail -n 5 sim.log; echo "error: the speed run on $$build failed"; exit 1; }; \
		cycles=$$(sed -n 's/^PASS .*(\([0-9]*\) cycles).*/\1/p' sim.log); \
		read wall user system < time.txt; \
		awk -v b=$$build -v c=$$cycles -v w=$$wall -v u=$$user -v s=$$system 'BEGIN { \
			printf "%s: %d cycles, %.1f s wall, %.1f s processor, %.3f Mcycles/s wall, %.3f Mcycles/s processor\n", \
				b, c, w, u + s, c / w / 1e6, c / (u + s) / 1e6 }'; \
		cd $(ROOT); \
	done

# Top-level tests
#
# Every test runs tb_top on one case file from dv/tests/cases. The CI set uses
# reduced versions of the isolation and capacity targets and leaves the
# 128-byte payloads to the full set; FULL=1 (or make test-top-full) adds the
# full-size runs. Time limits allow 0.1 million cycles a second.

TOP_CPP := dv/top/tb_top.cpp dv/top/case_file.cpp dv/common/wr_air.cpp dv/common/wr_burst.cpp \
           dv/common/wr_bfm.cpp dv/common/wr_model.cpp

# The default simulator runs the whole chain with every checker bound at about
# 10,000 cycles a second, thirty times slower than Verilator, so these runs use
# Verilator.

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

TOP_CI_CASES := registers:300 one_burst:450 all_channels:480 back_to_back:750 corners:500 \
                strong_bursts:480 adjacent:460 dc_edges:460 reset_random:740 disable_busy:510 commit_idle:300 \
                ring_full_pps:570 ring_move:440 axi_error:300 capacity:580 isolation:780 reset_traffic:860
TOP_FULL_CASES := payload_lengths:2000 capacity_full:4020 isolation_full:2060

$(foreach item,$(TOP_CI_CASES),$(eval $(call top_test,$(word 1,$(subst :, ,$(item))),$(word 2,$(subst :, ,$(item))))))

ifeq ($(FULL),1)
$(foreach item,$(TOP_FULL_CASES),$(eval $(call top_test,$(word 1,$(subst :, ,$(item))),$(word 2,$(subst :, ,$(item))))))
endif

.PHONY: test-top-full
test-top-full:
	@$(MAKE) --no-print-directory test FULL=1 \
		TEST_FILTER="$(foreach item,$(TOP_FULL_CASES),top_$(word 1,$(subst :, ,$(item))))"

# Directed tests for coverage closure

# Refused shadow writes, a ring move with records left to drain and a reset in traffic, in 0.07 s of air
TESTS += top_host_actions
top_host_actions_SIM     := verilator
top_host_actions_TOP     := tb_top
top_host_actions_BUILD   := tb_top
top_host_actions_F       := dv/top/tb_top.f
top_host_actions_CPP      = $(TOP_CPP)
top_host_actions_CFLAGS  := -I$(ROOT)/dv/top
top_host_actions_ARGS    := +seed=1 +case=$(ROOT)/dv/covx/host_actions.case
top_host_actions_TIMEOUT := 600

# The burst of top_one_burst beside a burst on channel 6 that an abort cuts in its middle
TESTS += top_burst_abort
top_burst_abort_SIM     := verilator
top_burst_abort_TOP     := tb_top
top_burst_abort_BUILD   := tb_top
top_burst_abort_F       := dv/top/tb_top.f
top_burst_abort_CPP      = $(TOP_CPP)
top_burst_abort_CFLAGS  := -I$(ROOT)/dv/top
top_burst_abort_ARGS    := +seed=1 +case=$(ROOT)/dv/covx/burst_abort.case
top_burst_abort_TIMEOUT := 900

# AGC gain step driven to its top and bottom limits and held there
TESTS += ingress_agc_limits
ingress_agc_limits_TOP     := tb_ingress
ingress_agc_limits_F       := dv/ingress/tb_ingress.f
ingress_agc_limits_CPP     := dv/covx/agc_limits.cpp
ingress_agc_limits_ARGS    := +seed=1
ingress_agc_limits_TIMEOUT := 120

# LATE_RESULTS count and the late-result bit of IRQ_STATUS, enabled, cleared and masked
TESTS += regs_late_results
regs_late_results_TOP     := tb_regs
regs_late_results_F       := dv/regs/tb_regs.f
regs_late_results_CPP     := dv/covx/late_results.cpp
regs_late_results_ARGS    := +seed=1
regs_late_results_TIMEOUT := 120

# Abort of a channel in the DRAIN hold after a header above its length limit, and the quiet time after it
TESTS += ctx_hold_abort
ctx_hold_abort_TOP     := tb_ctx
ctx_hold_abort_F       := dv/ctx/tb_ctx.f
ctx_hold_abort_CPP     := dv/covx/ctx_hold_abort.cpp
ctx_hold_abort_ARGS    := +seed=1
ctx_hold_abort_TIMEOUT := 300

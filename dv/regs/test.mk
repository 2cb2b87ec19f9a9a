# Register block unit tests

REGS_SCENARIOS := regs_map regs_lock regs_ring_apply regs_timebase regs_irq regs_reset regs_antenna_b \
                  regs_readback regs_power_log2 regs_node regs_node_load \
                  regs_byte_lanes regs_unmapped regs_pps_reset regs_commit_ready

define regs_test
TESTS += $(1)
$(1)_TOP     := tb_regs
$(1)_F       := dv/regs/tb_regs.f
$(1)_CPP     := dv/regs/test_regs.cpp
$(1)_ARGS    := +seed=1 +scenario=$(1)
$(1)_TIMEOUT := 120
endef

$(foreach scenario,$(REGS_SCENARIOS),$(eval $(call regs_test,$(scenario))))

# The counters' saturation needs them preloaded near full scale
regs_antenna_b_ARGS += +counter_preset

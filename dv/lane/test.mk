# Tracking-lane tests: wr_tsrch and wr_trk on 32 channel contexts
TESTS += lane_ber lane_r1 lane_lock lane_estimates

lane_ber_TOP     := tb_lane
lane_ber_F       := dv/lane/tb_lane.f
lane_ber_CPP     := dv/lane/lane.cpp
lane_ber_ARGS    := +seed=1 +mode=ber
lane_ber_TIMEOUT := 900

lane_r1_TOP      := tb_lane
lane_r1_F        := dv/lane/tb_lane.f
lane_r1_CPP      := dv/lane/lane.cpp
lane_r1_ARGS     := +seed=1 +mode=r1
lane_r1_TIMEOUT  := 900

lane_lock_TOP     := tb_lane
lane_lock_F       := dv/lane/tb_lane.f
lane_lock_CPP     := dv/lane/lane.cpp
lane_lock_ARGS    := +seed=1 +mode=lock
lane_lock_TIMEOUT := 600

lane_estimates_TOP     := tb_lane
lane_estimates_F       := dv/lane/tb_lane.f
lane_estimates_CPP     := dv/lane/lane.cpp
lane_estimates_ARGS    := +seed=1 +mode=estimates
lane_estimates_TIMEOUT := 600

# The same estimates with the DDC's halfband response on the bursts
TESTS += lane_estimates_ddc
lane_estimates_ddc_TOP     := tb_lane
lane_estimates_ddc_F       := dv/lane/tb_lane.f
lane_estimates_ddc_CPP     := dv/lane/lane.cpp
lane_estimates_ddc_ARGS    := +seed=1 +mode=estimates +ddc=1
lane_estimates_ddc_TIMEOUT := 600

# R1 at the late detection phases, measured without a target
TESTS += lane_r1_late
lane_r1_late_TOP     := tb_lane
lane_r1_late_F       := dv/lane/tb_lane.f
lane_r1_late_CPP     := dv/lane/lane.cpp
lane_r1_late_ARGS    := +seed=1 +mode=r1_late
lane_r1_late_TIMEOUT := 900

# AGC gain steps in the middle of the frame, through the DDC's halfbands
TESTS += lane_gain_steps
lane_gain_steps_TOP     := tb_lane
lane_gain_steps_F       := dv/lane/tb_lane.f
lane_gain_steps_CPP     := dv/lane/lane.cpp
lane_gain_steps_ARGS    := +seed=1 +mode=gain +ddc=1
lane_gain_steps_TIMEOUT := 900

# Es/N0 of strong bursts up to and past the field's full scale, through the DDC's
# halfbands. It stays out of the CI set and joins the tests with FULL=1 or when a
# goal names it (make run-lane_estimates_strong).
ifneq ($(filter 1,$(FULL))$(filter %lane_estimates_strong,$(MAKECMDGOALS)),)
TESTS += lane_estimates_strong
endif
lane_estimates_strong_TOP     := tb_lane
lane_estimates_strong_F       := dv/lane/tb_lane.f
lane_estimates_strong_CPP     := dv/lane/lane.cpp
lane_estimates_strong_ARGS    := +seed=1 +mode=strong +ddc=1
lane_estimates_strong_TIMEOUT := 600

# Es/N0 of the shortest frames (8-byte payloads) at 10 to 16 dB through the DDC's halfbands,
# 128 bursts a point and rate. It stays out of the CI set for its run time and joins the tests
# with FULL=1 or when a goal names it (make run-lane_estimates_short).
ifneq ($(filter 1,$(FULL))$(filter %lane_estimates_short,$(MAKECMDGOALS)),)
TESTS += lane_estimates_short
endif
lane_estimates_short_TOP     := tb_lane
lane_estimates_short_F       := dv/lane/tb_lane.f
lane_estimates_short_CPP     := dv/lane/lane.cpp
lane_estimates_short_ARGS    := +seed=1 +mode=estimates_short +ddc=1 +max_cycles=600000000
lane_estimates_short_TIMEOUT := 2400

# Floating-point model of the Es/N0 floor on bursts through the DDC's halfbands,
# outside the test set (make lane-esn0-floor)
.PHONY: lane-esn0-floor
lane-esn0-floor:
	python3 dv/lane/esn0_floor.py

# Larger AGC changes and short power blocks at the slow rates, with the tap gain
# from the DDC's gain history. They are outside CI and run with FULL=1, for
# example make FULL=1 run-lane_gain_attack.
ifeq ($(FULL),1)
TESTS += lane_gain_attack lane_gain_short_blocks

lane_gain_attack_TOP     := tb_lane
lane_gain_attack_F       := dv/lane/tb_lane.f
lane_gain_attack_CPP     := dv/lane/lane.cpp
lane_gain_attack_ARGS    := +seed=1 +mode=gain +ddc=1 +steps=attack
lane_gain_attack_TIMEOUT := 900

lane_gain_short_blocks_TOP     := tb_lane
lane_gain_short_blocks_F       := dv/lane/tb_lane.f
lane_gain_short_blocks_CPP     := dv/lane/lane.cpp
lane_gain_short_blocks_ARGS    := +seed=1 +mode=gain +ddc=1 +steps=short +power_log2=10
lane_gain_short_blocks_TIMEOUT := 900
endif

# The short-block steps at every POWER_LOG2 that CTRL stores, with two seeds each. FULL=1,
# GAIN_BLOCKS=1 or a goal that names one declares them, and make test-lane-gain-blocks runs all twelve.
LANE_GAIN_BLOCKS_TESTS := $(foreach log2,10 11 12 13 14 15,$(foreach seed,1 2,lane_gain_blocks_p$(log2)_s$(seed)))

ifneq ($(filter 1,$(FULL) $(GAIN_BLOCKS))$(filter $(addprefix %,$(LANE_GAIN_BLOCKS_TESTS)),$(MAKECMDGOALS)),)
TESTS += $(LANE_GAIN_BLOCKS_TESTS)
endif

$(foreach log2,10 11 12 13 14 15,$(foreach seed,1 2,\
	$(eval lane_gain_blocks_p$(log2)_s$(seed)_TOP     := tb_lane)\
	$(eval lane_gain_blocks_p$(log2)_s$(seed)_BUILD   := tb_lane_gain_blocks)\
	$(eval lane_gain_blocks_p$(log2)_s$(seed)_F       := dv/lane/tb_lane.f)\
	$(eval lane_gain_blocks_p$(log2)_s$(seed)_CPP     := dv/lane/lane.cpp)\
	$(eval lane_gain_blocks_p$(log2)_s$(seed)_ARGS    := +seed=$(seed) +mode=gain +ddc=1 +steps=short +power_log2=$(log2))\
	$(eval lane_gain_blocks_p$(log2)_s$(seed)_TIMEOUT := 900)))

.PHONY: test-lane-gain-blocks
test-lane-gain-blocks:
	@$(MAKE) --no-print-directory test GAIN_BLOCKS=1 TEST_FILTER="$(LANE_GAIN_BLOCKS_TESTS)"

# Combined channels: antenna B on lane 1, outside CI until their run times are settled. FULL=1,
# COMBINED=1 or a goal that names one declares them, and make test-lane-combined runs all seven.
LANE_COMBINED_TESTS := lane_combined_ber lane_combined_dead lane_combined_fading \
	lane_combined_antiphase lane_combined_esn0 lane_combined_low lane_combined_esn0_spread

ifneq ($(filter 1,$(FULL) $(COMBINED))$(filter $(addprefix %,$(LANE_COMBINED_TESTS)),$(MAKECMDGOALS)),)
TESTS += $(LANE_COMBINED_TESTS)
endif

$(foreach test,$(LANE_COMBINED_TESTS),$(eval $(test)_TOP := tb_lane))
$(foreach test,$(LANE_COMBINED_TESTS),$(eval $(test)_BUILD := tb_lane_combined))
$(foreach test,$(LANE_COMBINED_TESTS),$(eval $(test)_F := dv/lane/tb_lane.f))
$(foreach test,$(LANE_COMBINED_TESTS),$(eval $(test)_CPP := dv/lane/lane.cpp))
$(foreach test,$(LANE_COMBINED_TESTS),$(eval $(test)_TIMEOUT := 900))

lane_combined_ber_ARGS       := +seed=1 +mode=combined_ber
lane_combined_dead_ARGS      := +seed=1 +mode=combined_dead
lane_combined_fading_ARGS    := +seed=1 +mode=combined_fading
lane_combined_antiphase_ARGS := +seed=1 +mode=combined_antiphase
lane_combined_esn0_ARGS      := +seed=1 +mode=combined_esn0 +ddc=1
lane_combined_low_ARGS       := +seed=1 +mode=combined_low +ddc=1
lane_combined_esn0_spread_ARGS := +seed=1 +mode=combined_esn0_spread +ddc=1 +max_cycles=1200000000

# The two longest take more than the group's common limit
lane_combined_low_TIMEOUT         := 1800
lane_combined_esn0_spread_TIMEOUT := 2400

.PHONY: test-lane-combined
test-lane-combined:
	@$(MAKE) --no-print-directory test COMBINED=1 TEST_FILTER="$(LANE_COMBINED_TESTS)"

# The aided detection phases: R1 from windows that hold a quarter to a half of the carrier
# preamble, two runs to compare it with, and weak aided bursts from their search hits to the
# decoded frame. Each takes longer than a CI test may, so FULL=1, AIDED=1 or a goal that names one
# declares them, and make test-lane-aided runs them after the search run whose hits the decode reads.
LANE_AIDED_TESTS := lane_aided_r1 lane_aided_r1_3db lane_aided_r1_release lane_aided_decode

ifneq ($(filter 1,$(FULL) $(AIDED))$(filter $(addprefix %,$(LANE_AIDED_TESTS)),$(MAKECMDGOALS)),)
TESTS += $(LANE_AIDED_TESTS)
endif

$(foreach test,$(LANE_AIDED_TESTS),$(eval $(test)_TOP := tb_lane))
$(foreach test,$(LANE_AIDED_TESTS),$(eval $(test)_BUILD := tb_lane_aided))
$(foreach test,$(LANE_AIDED_TESTS),$(eval $(test)_F := dv/lane/tb_lane.f))
$(foreach test,$(LANE_AIDED_TESTS),$(eval $(test)_CPP := dv/lane/aided_lane.cpp dv/common/wr_air.cpp))
$(foreach test,$(LANE_AIDED_TESTS),$(eval $(test)_TIMEOUT := 1800))

lane_aided_r1_ARGS     := +seed=1 +mode=r1_aided
# The aided phases at the release's 3 dB, and 2 to 3 dB at the release's phases, to compare with
lane_aided_r1_3db_ARGS := +seed=1 +mode=r1_aided +low_cdb=30 +high_cdb=30 +trials=18
lane_aided_r1_release_ARGS := +seed=1 +mode=r1_aided +first_end=16 +last_end=65 +trials=3
lane_aided_decode_ARGS := +seed=1 +mode=decode_aided \
	+hits=$(ROOT)/$(RUN_ROOT)/search_aided_hits/aided_hits.txt

.PHONY: test-lane-aided
test-lane-aided:
	@$(MAKE) --no-print-directory test AIDED=1 TEST_FILTER="search_aided_hits"
	@$(MAKE) --no-print-directory test AIDED=1 TEST_FILTER="$(LANE_AIDED_TESTS)"

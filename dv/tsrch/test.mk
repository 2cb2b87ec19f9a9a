# Timing search unit test
TESTS += tsrch_unit
tsrch_unit_TOP     := tb_tsrch
tsrch_unit_F       := dv/tsrch/tb_tsrch.f
tsrch_unit_CPP     := dv/tsrch/tsrch_unit.cpp
tsrch_unit_ARGS    := +seed=1
tsrch_unit_TIMEOUT := 300

# Both lanes, bit-exact against the two-lane model
# $(1): case, $(2): seed
define tsrch_lanes_test
TESTS += tsrch_lanes_$(1)
tsrch_lanes_$(1)_TOP     := tb_tsrch_lanes
tsrch_lanes_$(1)_BUILD   := tb_tsrch_lanes
tsrch_lanes_$(1)_F       := dv/tsrch/tb_tsrch_lanes.f
tsrch_lanes_$(1)_CPP     := dv/tsrch/tsrch_lanes.cpp
tsrch_lanes_$(1)_ARGS    := +seed=$(2) +test=$(1)
tsrch_lanes_$(1)_TIMEOUT := 120
endef

# Two full-scale lanes, totals of up to 8 blocks
$(eval $(call tsrch_lanes_test,full,1))

# Lane weights and shifts of 0 to 31, with a reset in mid-traffic
$(eval $(call tsrch_lanes_test,shift,2))

# Lane 1 absent in single slots, short gaps and long losses
$(eval $(call tsrch_lanes_test,drop,3))

# A dead lane 13 dB above the live one, against the live lane alone
$(eval $(call tsrch_lanes_test,dead,4))

# The same at 6 to 12 dB, where the live lane alone can miss: the weighted pair must find the
# generator's boundary wherever the live lane alone does
$(eval $(call tsrch_lanes_test,dead_low,5))
tsrch_lanes_dead_low_ARGS := +seed=5 +test=dead_low +live_low_db=6 +live_high_db=12 +rounds=12000 +judge_truth=1

# The dead-lane trios with the shifts that wr_fft's rule gives on each trio's own detecting
# window, quantized as the search buffer does, at 12 to 16 dB and at 6 to 12 dB
$(eval $(call tsrch_lanes_test,dead_fft,4))
tsrch_lanes_dead_fft_ARGS := +seed=4 +test=dead_fft +fft_shifts=1

$(eval $(call tsrch_lanes_test,dead_fft_low,5))
tsrch_lanes_dead_fft_low_ARGS := +seed=5 +test=dead_fft_low +fft_shifts=1 +live_low_db=6 +live_high_db=12 +rounds=12000 +judge_truth=1

# The shift model of the dead-lane trios against wr_fft's own bins, block exponents and shifts,
# on the windows that the combined transform tests write, outside the test set
TSRCH_SHIFT_RUNS := fft_combined fft_combined_dead fft_combined_absent fft_kept_lanes
.PHONY: tsrch-fft-shift-check
tsrch-fft-shift-check: $(addprefix run-,$(TSRCH_SHIFT_RUNS))
	@mkdir -p build/tsrch
	$(CXX) -O2 -std=c++17 -Wall -o build/tsrch/fft_shift_check dv/tsrch/fft_shift_check.cpp
	build/tsrch/fft_shift_check $(addprefix $(RUN_ROOT)/,$(TSRCH_SHIFT_RUNS))

# Channelizer tests

# Response of every channel against the prototype mask, and outputs against the model
TESTS += chan_mask
chan_mask_TOP     := tb_chan
chan_mask_F       := dv/chan/tb_chan.f
chan_mask_CPP     := dv/chan/test_chan.cpp
chan_mask_ARGS    := +seed=1 +mode=mask
chan_mask_POST    := python3 dv/chan/check_chan.py mask $(RUN_DIR)
chan_mask_TIMEOUT := 600

# DC offset and DC step beside tones in channels 0 and 31
TESTS += chan_dc
chan_dc_TOP     := tb_chan
chan_dc_F       := dv/chan/tb_chan.f
chan_dc_CPP     := dv/chan/test_chan.cpp
chan_dc_ARGS    := +seed=2 +mode=dc
chan_dc_POST    := python3 dv/chan/check_chan.py dc $(RUN_DIR)
chan_dc_TIMEOUT := 600

# Samples at the nominal rate, every cycle and with random gaps; resets in a filter pass and
# in the transform, each followed by a sample in the first cycle
TESTS += chan_flow
chan_flow_TOP     := tb_chan
chan_flow_F       := dv/chan/tb_chan.f
chan_flow_CPP     := dv/chan/test_chan.cpp
chan_flow_ARGS    := +seed=3 +mode=flow
chan_flow_POST    := python3 dv/chan/check_chan.py flow $(RUN_DIR)
chan_flow_TIMEOUT := 600

# Both antennas with the same samples give the same outputs
TESTS += chan_same
chan_same_TOP     := tb_chan
chan_same_F       := dv/chan/tb_chan.f
chan_same_CPP     := dv/chan/test_chan.cpp
chan_same_ARGS    := +seed=5 +mode=same
chan_same_POST    := python3 dv/chan/check_chan.py same $(RUN_DIR)
chan_same_TIMEOUT := 300

# Pairing of B by count: late within and beyond the wait, too far ahead, lost and found, disabled
TESTS += chan_pair
chan_pair_TOP     := tb_chan
chan_pair_F       := dv/chan/tb_chan.f
chan_pair_CPP     := dv/chan/test_chan.cpp
chan_pair_ARGS    := +seed=6 +mode=pair
chan_pair_POST    := python3 dv/chan/check_chan.py pair $(RUN_DIR)
chan_pair_TIMEOUT := 600

# Full-scale input, whose rotation saturates both parts of the sample at both ends
TESTS += chan_saturate
chan_saturate_TOP     := tb_chan
chan_saturate_F       := dv/chan/tb_chan.f
chan_saturate_CPP     := dv/chan/test_chan.cpp
chan_saturate_ARGS    := +seed=9 +mode=saturate
chan_saturate_POST    := python3 dv/chan/check_chan.py saturate $(RUN_DIR)
chan_saturate_TIMEOUT := 300

# Ingress into the channelizer at 1.024 MS/s with jitter and bursts: no overflow, and a reset
TESTS += chan_intake
chan_intake_TOP     := tb_front
chan_intake_F       := dv/chan/tb_front.f
chan_intake_CPP     := dv/chan/test_front.cpp
chan_intake_ARGS    := +seed=4 +mode=intake
chan_intake_POST    := python3 dv/chan/check_front.py $(RUN_DIR)
chan_intake_TIMEOUT := 600

# c1: both antennas at the worst intake, a frame ending 585 cycles late and the next on time
TESTS += chan_jitter
chan_jitter_TOP     := tb_front
chan_jitter_F       := dv/chan/tb_front.f
chan_jitter_CPP     := dv/chan/test_front.cpp
chan_jitter_ARGS    := +seed=7 +mode=jitter
chan_jitter_POST    := python3 dv/chan/check_front.py $(RUN_DIR) 1
chan_jitter_TIMEOUT := 600

# B's bursts on the frames where A is on time: B's frame end up to 624 cycles after A's, so the
# frames whose end comes after the wait slip, and only those
TESTS += chan_jitter_cross
chan_jitter_cross_TOP     := tb_front
chan_jitter_cross_F       := dv/chan/tb_front.f
chan_jitter_cross_CPP     := dv/chan/test_front.cpp
chan_jitter_cross_ARGS    := +seed=8 +mode=jitter +cross=1
chan_jitter_cross_POST    := python3 dv/chan/check_front.py $(RUN_DIR) 1
chan_jitter_cross_TIMEOUT := 600

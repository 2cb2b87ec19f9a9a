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

# Ingress into the channelizer at 1.024 MS/s with jitter and bursts: no overflow, and a reset
TESTS += chan_intake
chan_intake_TOP     := tb_front
chan_intake_F       := dv/chan/tb_front.f
chan_intake_CPP     := dv/chan/test_front.cpp
chan_intake_ARGS    := +seed=4
chan_intake_POST    := python3 dv/chan/check_front.py $(RUN_DIR)
chan_intake_TIMEOUT := 600

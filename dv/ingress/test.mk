# Ingress tests

# DC removal, gain, power meter, AGC steps, freeze, target changes and the dead band edges against the model
TESTS += ingress_model
ingress_model_TOP     := tb_ingress
ingress_model_F       := dv/ingress/tb_ingress.f
ingress_model_CPP     := dv/ingress/test_ingress.cpp
ingress_model_ARGS    := +seed=1 +mode=model
ingress_model_POST    := python3 dv/ingress/check_ingress.py $(RUN_DIR) --band-edges
ingress_model_TIMEOUT := 600

# Queue overflow with the channelizer held off, backpressure bursts and resets in mid-traffic
TESTS += ingress_flow
ingress_flow_TOP     := tb_ingress
ingress_flow_F       := dv/ingress/tb_ingress.f
ingress_flow_CPP     := dv/ingress/test_ingress.cpp
ingress_flow_ARGS    := +seed=2 +mode=flow
ingress_flow_POST    := python3 dv/ingress/check_ingress.py $(RUN_DIR)
ingress_flow_TIMEOUT := 300

# AGC settling from just outside the dead band after a walk, against a settling limit and the rule
TESTS += ingress_agc_settle
ingress_agc_settle_TOP     := tb_ingress
ingress_agc_settle_F       := dv/ingress/tb_ingress.f
ingress_agc_settle_CPP     := dv/ingress/test_ingress.cpp
ingress_agc_settle_ARGS    := +seed=3 +mode=agc_settle
ingress_agc_settle_POST    := python3 dv/ingress/check_ingress.py $(RUN_DIR) --settle
ingress_agc_settle_TIMEOUT := 900

# Antenna B's front end: ready out of reset, reset values and no drop count while B_ENABLE is clear
TESTS += ingress_b_enable
ingress_b_enable_TOP     := tb_ingress_b
ingress_b_enable_F       := dv/ingress/tb_ingress_b.f
ingress_b_enable_CPP     := dv/ingress/test_ingress_b.cpp
ingress_b_enable_ARGS    := +seed=4
ingress_b_enable_TIMEOUT := 120

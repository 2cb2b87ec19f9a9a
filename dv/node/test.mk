# Node memory unit tests

NODE_SCENARIOS := node_arbiter node_order node_aging node_random

define node_test
TESTS += $(1)
$(1)_TOP     := tb_node
$(1)_F       := dv/node/tb_node.f
$(1)_CPP     := dv/node/node_test.cpp dv/common/wr_node_model.cpp dv/common/wr_burst.cpp dv/common/wr_air.cpp
$(1)_ARGS    := +seed=1 +scenario=$(1)
$(1)_TIMEOUT := 240
endef

$(foreach scenario,$(NODE_SCENARIOS),$(eval $(call node_test,$(scenario))))

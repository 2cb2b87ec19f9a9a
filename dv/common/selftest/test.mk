# Burst generator and reference model self test

TESTS += top_selftest
top_selftest_TOP     := tb_selftest
top_selftest_F       := dv/common/selftest/tb_selftest.f
top_selftest_CPP     := dv/common/selftest/selftest.cpp dv/common/wr_air.cpp dv/common/wr_burst.cpp \
                        dv/common/wr_bfm.cpp dv/common/wr_model.cpp dv/common/wr_node_model.cpp
top_selftest_ARGS    := +seed=1
top_selftest_TIMEOUT := 120

# Timing search unit test
TESTS += tsrch_unit
tsrch_unit_TOP     := tb_tsrch
tsrch_unit_F       := dv/tsrch/tb_tsrch.f
tsrch_unit_CPP     := dv/tsrch/tsrch_unit.cpp
tsrch_unit_ARGS    := +seed=1
tsrch_unit_TIMEOUT := 300

# Tracker unit test
TESTS += trk_unit
trk_unit_TOP     := tb_trk
trk_unit_F       := dv/trk/tb_trk.f
trk_unit_CPP     := dv/trk/trk_unit.cpp
trk_unit_ARGS    := +seed=1
trk_unit_TIMEOUT := 300

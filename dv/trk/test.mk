# Tracker unit test
TESTS += trk_unit
trk_unit_TOP     := tb_trk
trk_unit_F       := dv/trk/tb_trk.f
trk_unit_CPP     := dv/trk/trk_unit.cpp
trk_unit_ARGS    := +seed=1
trk_unit_TIMEOUT := 300

# Long frames that reach the longest Es/N0 average
TESTS += trk_long
trk_long_TOP     := tb_trk
trk_long_F       := dv/trk/tb_trk.f
trk_long_CPP     := dv/trk/trk_unit.cpp
trk_long_ARGS    := +seed=2 +rounds=36000 +long_bursts=50
trk_long_TIMEOUT := 900

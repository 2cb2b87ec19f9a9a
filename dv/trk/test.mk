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

# Combined channels against the combiner's model, and the combiner's cases
TESTS += trk_combine trk_combine_switch trk_combine_antiphase trk_combine_absent trk_combine_dead \
	trk_combine_saturation trk_combine_gain_symbol
trk_combine_TOP     := tb_trk_comb
trk_combine_F       := dv/trk/tb_trk_comb.f
trk_combine_CPP     := dv/trk/trk_combine.cpp
trk_combine_ARGS    := +seed=1 +mode=exact
trk_combine_TIMEOUT := 300

trk_combine_switch_BUILD    := trk_combine
trk_combine_switch_TOP      := tb_trk_comb
trk_combine_switch_F        := dv/trk/tb_trk_comb.f
trk_combine_switch_CPP      := dv/trk/trk_combine.cpp
trk_combine_switch_ARGS     := +seed=1 +mode=switch
trk_combine_switch_TIMEOUT  := 300

trk_combine_antiphase_BUILD   := trk_combine
trk_combine_antiphase_TOP     := tb_trk_comb
trk_combine_antiphase_F       := dv/trk/tb_trk_comb.f
trk_combine_antiphase_CPP     := dv/trk/trk_combine.cpp
trk_combine_antiphase_ARGS    := +seed=1 +mode=antiphase
trk_combine_antiphase_TIMEOUT := 300

trk_combine_absent_BUILD   := trk_combine
trk_combine_absent_TOP     := tb_trk_comb
trk_combine_absent_F       := dv/trk/tb_trk_comb.f
trk_combine_absent_CPP     := dv/trk/trk_combine.cpp
trk_combine_absent_ARGS    := +seed=1 +mode=absent
trk_combine_absent_TIMEOUT := 300

trk_combine_dead_BUILD   := trk_combine
trk_combine_dead_TOP     := tb_trk_comb
trk_combine_dead_F       := dv/trk/tb_trk_comb.f
trk_combine_dead_CPP     := dv/trk/trk_combine.cpp
trk_combine_dead_ARGS    := +seed=1 +mode=dead
trk_combine_dead_TIMEOUT := 300

trk_combine_saturation_BUILD   := trk_combine
trk_combine_saturation_TOP     := tb_trk_comb
trk_combine_saturation_F       := dv/trk/tb_trk_comb.f
trk_combine_saturation_CPP     := dv/trk/trk_combine.cpp
trk_combine_saturation_ARGS    := +seed=1 +mode=saturation
trk_combine_saturation_TIMEOUT := 300

trk_combine_gain_symbol_BUILD   := trk_combine
trk_combine_gain_symbol_TOP     := tb_trk_comb
trk_combine_gain_symbol_F       := dv/trk/tb_trk_comb.f
trk_combine_gain_symbol_CPP     := dv/trk/trk_combine.cpp
trk_combine_gain_symbol_ARGS    := +seed=1 +mode=gain_symbol
trk_combine_gain_symbol_TIMEOUT := 300

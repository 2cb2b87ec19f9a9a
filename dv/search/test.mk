# Search-lane tests: wr_acqbuf and wr_fft with 32 channels of search-tap samples

SEARCH_CPP := dv/search/search_test.cpp dv/search/search_source.cpp dv/common/wr_air.cpp

TESTS += search_false search_detect search_agc search_rates search_strong

search_false_TOP     := tb_search
search_false_F       := dv/search/tb_search.f
search_false_CPP     := $(SEARCH_CPP)
search_false_ARGS    := +seed=1 +test=false +windows=2000
search_false_TIMEOUT := 900

search_detect_TOP     := tb_search
search_detect_F       := dv/search/tb_search.f
search_detect_CPP     := $(SEARCH_CPP)
search_detect_ARGS    := +seed=1 +test=detect +trials=8
search_detect_TIMEOUT := 900

search_agc_TOP     := tb_search
search_agc_F       := dv/search/tb_search.f
search_agc_CPP     := $(SEARCH_CPP)
search_agc_ARGS    := +seed=1 +test=agc
search_agc_TIMEOUT := 600

search_rates_TOP     := tb_search
search_rates_F       := dv/search/tb_search.f
search_rates_CPP     := $(SEARCH_CPP)
search_rates_ARGS    := +seed=1 +test=rates
search_rates_TIMEOUT := 600

search_strong_TOP     := tb_search
search_strong_F       := dv/search/tb_search.f
search_strong_CPP     := $(SEARCH_CPP)
search_strong_ARGS    := +seed=1 +test=strong +trials=3
search_strong_TIMEOUT := 900

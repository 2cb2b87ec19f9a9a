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

# Other rates at their own threshold: false detections over 2,000 noise-only windows, and
# detection at Es/N0 = 3 dB. Bursts at 31.25 symbols/s are the longest, so that rate runs fewer.
# $(1): rate code, $(2): bursts a channel, $(3): time limit in seconds
define search_rate_tests
TESTS += search_false_rate$(1) search_detect_rate$(1)

search_false_rate$(1)_TOP     := tb_search
search_false_rate$(1)_BUILD   := tb_search
search_false_rate$(1)_F       := dv/search/tb_search.f
search_false_rate$(1)_CPP     := $$(SEARCH_CPP)
search_false_rate$(1)_ARGS    := +seed=1 +test=false +rate=$(1) +windows=2000
search_false_rate$(1)_TIMEOUT := $(3)

search_detect_rate$(1)_TOP     := tb_search
search_detect_rate$(1)_BUILD   := tb_search
search_detect_rate$(1)_F       := dv/search/tb_search.f
search_detect_rate$(1)_CPP     := $$(SEARCH_CPP)
search_detect_rate$(1)_ARGS    := +seed=1 +test=detect +rate=$(1) +trials=$(2)
search_detect_rate$(1)_TIMEOUT := $(3)
endef

$(eval $(call search_rate_tests,0,4,900))

# Search-lane tests: wr_acqbuf and wr_fft with 32 channels of search-tap samples

SEARCH_CPP := dv/search/search_test.cpp dv/search/search_source.cpp dv/common/wr_air.cpp

TESTS += search_false search_detect search_agc search_rates search_strong search_antenna_switch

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

search_antenna_switch_TOP     := tb_search
search_antenna_switch_F       := dv/search/tb_search.f
search_antenna_switch_CPP     := $(SEARCH_CPP)
search_antenna_switch_ARGS    := +seed=1 +test=antenna_switch +trials=2
search_antenna_switch_TIMEOUT := 600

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
# $(1): rate code, $(2): bursts a channel, $(3): time limit in seconds, $(4): noise-only windows
define search_rate_tests
TESTS += search_false_rate$(1) search_detect_rate$(1)

search_false_rate$(1)_TOP     := tb_search
search_false_rate$(1)_BUILD   := tb_search
search_false_rate$(1)_F       := dv/search/tb_search.f
search_false_rate$(1)_CPP     := $$(SEARCH_CPP)
search_false_rate$(1)_ARGS    := +seed=1 +test=false +rate=$(1) +windows=$(4)
search_false_rate$(1)_TIMEOUT := $(3)

search_detect_rate$(1)_TOP     := tb_search
search_detect_rate$(1)_BUILD   := tb_search
search_detect_rate$(1)_F       := dv/search/tb_search.f
search_detect_rate$(1)_CPP     := $$(SEARCH_CPP)
search_detect_rate$(1)_ARGS    := +seed=1 +test=detect +rate=$(1) +trials=$(2)
search_detect_rate$(1)_TIMEOUT := $(3)
endef

$(eval $(call search_rate_tests,0,4,900,2000))

# Rates 2 to 5 (125 to 1,000 symbols/s) at the threshold of 24.0 stay out of CI, and FULL=1 (or
# make test-search-rates) declares them. At 125 symbols/s the false run takes 35 million cycles and
# the detection run 100 million, and both halve with every step up in rate.
SEARCH_RATE_CASES   := 2:16:600 3:16:600 4:16:300 5:16:300
SEARCH_RATE_WINDOWS ?= 2000

# Let the watchdog follow the window count, because 125 symbols/s needs 18,400 cycles a window
SEARCH_RATE_WATCHDOG := $(shell echo $$(( $(SEARCH_RATE_WINDOWS) * 20000 + 10000000 )))

ifeq ($(FULL),1)
$(foreach item,$(SEARCH_RATE_CASES),$(eval $(call search_rate_tests,$(word 1,$(subst :, ,$(item))),$(word 2,$(subst :, ,$(item))),$(word 3,$(subst :, ,$(item))),$(SEARCH_RATE_WINDOWS))))
$(foreach item,$(SEARCH_RATE_CASES),$(eval search_false_rate$(word 1,$(subst :, ,$(item)))_ARGS += +max_cycles=$(SEARCH_RATE_WATCHDOG)))
endif

.PHONY: test-search-rates
test-search-rates:
	@$(MAKE) --no-print-directory test FULL=1 \
		TEST_FILTER="$(foreach item,$(SEARCH_RATE_CASES),$(addsuffix $(word 1,$(subst :, ,$(item))),search_false_rate search_detect_rate))"

# Combined channels at 62.5 symbols/s, outside CI until their run times are settled. FULL=1,
# COMBINED=1 or a goal that names one declares them, and make test-search-combined runs all four.
SEARCH_COMBINED_TESTS := search_combined_detect search_combined_false search_combined_dead \
	search_combined_absent

ifneq ($(filter 1,$(FULL) $(COMBINED))$(filter $(addprefix %,$(SEARCH_COMBINED_TESTS)),$(MAKECMDGOALS)),)
TESTS += $(SEARCH_COMBINED_TESTS)
endif

$(foreach test,$(SEARCH_COMBINED_TESTS),$(eval $(test)_TOP := tb_search))
$(foreach test,$(SEARCH_COMBINED_TESTS),$(eval $(test)_BUILD := tb_search))
$(foreach test,$(SEARCH_COMBINED_TESTS),$(eval $(test)_F := dv/search/tb_search.f))
$(foreach test,$(SEARCH_COMBINED_TESTS),$(eval $(test)_CPP := $(SEARCH_CPP)))
$(foreach test,$(SEARCH_COMBINED_TESTS),$(eval $(test)_TIMEOUT := 900))

search_combined_detect_ARGS := +seed=1 +test=combined_detect +trials=8
search_combined_false_ARGS  := +seed=1 +test=combined_false +windows=2000
search_combined_dead_ARGS   := +seed=1 +test=combined_dead +trials=8 +windows=2000
search_combined_absent_ARGS := +seed=1 +test=combined_absent +trials=4 +windows=2000

.PHONY: test-search-combined
test-search-combined:
	@$(MAKE) --no-print-directory test COMBINED=1 TEST_FILTER="$(SEARCH_COMBINED_TESTS)"

# Floating-point model of the combined search statistic, outside the test set
.PHONY: search-combined-model
search-combined-model:
	python3 dv/search/combined_detect.py

# Aided search at AID_THRESHOLD 14.0. The runs at 1,000 symbols/s take under 30 processor seconds
# each and join CI. The others are longer: FULL=1, AIDED=1 or a goal that names one declares them,
# and make test-search-aided runs all seven. The false run at 62.5 symbols/s takes about 700
# million cycles for 20,000 windows of 2,048 points.
SEARCH_AIDED_CI   := search_aided_detect_rate5 search_aided_false_rate5 search_aided_both_rate5
SEARCH_AIDED_LONG := search_aided_detect search_aided_false search_aided_both search_aided_hits
SEARCH_AIDED_TESTS := $(SEARCH_AIDED_CI) $(SEARCH_AIDED_LONG)

TESTS += $(SEARCH_AIDED_CI)
ifneq ($(filter 1,$(FULL) $(AIDED))$(filter $(addprefix %,$(SEARCH_AIDED_LONG)),$(MAKECMDGOALS)),)
TESTS += $(SEARCH_AIDED_LONG)
endif

$(foreach test,$(SEARCH_AIDED_TESTS),$(eval $(test)_TOP := tb_search))
$(foreach test,$(SEARCH_AIDED_TESTS),$(eval $(test)_BUILD := tb_search))
$(foreach test,$(SEARCH_AIDED_TESTS),$(eval $(test)_F := dv/search/tb_search.f))
$(foreach test,$(SEARCH_AIDED_TESTS),$(eval $(test)_CPP := $(SEARCH_CPP)))

search_aided_detect_ARGS        := +seed=1 +test=aided_detect +rate=1 +trials=8
search_aided_detect_TIMEOUT     := 1800
search_aided_detect_rate5_ARGS  := +seed=1 +test=aided_detect +rate=5 +trials=8
search_aided_detect_rate5_TIMEOUT := 300
search_aided_false_ARGS         := +seed=1 +test=aided_false +rate=1 +windows=20000 \
	+max_cycles=900000000
search_aided_false_TIMEOUT      := 7200
search_aided_false_rate5_ARGS   := +seed=1 +test=aided_false +rate=5 +windows=20000
search_aided_false_rate5_TIMEOUT := 600
search_aided_both_ARGS          := +seed=1 +test=aided_both +rate=1 +windows=2000
search_aided_both_TIMEOUT       := 1800
search_aided_both_rate5_ARGS    := +seed=1 +test=aided_both +rate=5 +windows=2000
search_aided_both_rate5_TIMEOUT := 300

# First hits of 192 aided bursts at 2 dB, which lane_aided_decode takes from aided_hits.txt
search_aided_hits_ARGS          := +seed=1 +test=aided_hits +trials=6
search_aided_hits_TIMEOUT       := 900

.PHONY: test-search-aided
test-search-aided:
	@$(MAKE) --no-print-directory test AIDED=1 TEST_FILTER="$(SEARCH_AIDED_TESTS)"

# DDC unit tests

define ddc_test
TESTS += ddc_$(1)
ddc_$(1)_TOP     := tb_ddc
ddc_$(1)_F       := dv/ddc/tb_ddc.f
ddc_$(1)_CPP     := dv/ddc/ddc_test.cpp
ddc_$(1)_ARGS    := +test=$(1) +seed=$(2)
ddc_$(1)_TIMEOUT := 600
endef

$(eval $(call ddc_test,tones,1))
$(eval $(call ddc_test,nco,2))
$(eval $(call ddc_test,isolation,3))
$(eval $(call ddc_test,first,4))
$(eval $(call ddc_test,budget,5))
$(eval $(call ddc_test,backpressure,6))
$(eval $(call ddc_test,reset,7))
$(eval $(call ddc_test,antenna,8))
$(eval $(call ddc_test,budget_combined,9))
$(eval $(call ddc_test,outage,10))
$(eval $(call ddc_test,gain_blocks,11))

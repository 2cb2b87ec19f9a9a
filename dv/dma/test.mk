# Record writer unit tests

DMA_SCENARIOS := dma_basic dma_discard dma_stall dma_switch dma_error dma_coalesce dma_reset dma_fields

define dma_test
TESTS += $(1)
$(1)_TOP     := tb_dma
$(1)_F       := dv/dma/tb_dma.f
$(1)_CPP     := dv/dma/test_dma.cpp
$(1)_ARGS    := +seed=1 +scenario=$(1)
$(1)_TIMEOUT := 300
endef

$(foreach scenario,$(DMA_SCENARIOS),$(eval $(call dma_test,$(scenario))))

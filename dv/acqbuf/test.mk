# Search buffer unit tests

define acqbuf_test
TESTS += acqbuf_$(1)
acqbuf_$(1)_TOP     := tb_acqbuf
acqbuf_$(1)_F       := dv/acqbuf/tb_acqbuf.f
acqbuf_$(1)_CPP     := dv/acqbuf/acqbuf_test.cpp
acqbuf_$(1)_ARGS    := +test=$(1) +seed=$(2)
acqbuf_$(1)_TIMEOUT := 300
endef

$(eval $(call acqbuf_test,lanes,1))
$(eval $(call acqbuf_test,restart,2))
$(eval $(call acqbuf_test,present,3))
$(eval $(call acqbuf_test,antenna,4))
$(eval $(call acqbuf_test,slip,5))

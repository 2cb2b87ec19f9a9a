// Layout build of wr_acqbuf
-F ../../rtl/common.f
-F ../../rtl/wr_acqbuf/wr_acqbuf.f

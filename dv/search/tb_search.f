-F ../../rtl/common.f
-F ../../rtl/common_sim.f
-F ../../rtl/wr_acqbuf/wr_acqbuf.f
-F ../../rtl/wr_fft/wr_fft.f
../../rtl/wr_acqbuf/wr_acqbuf_checker.sv
../../rtl/wr_acqbuf/wr_acqbuf_bind.sv
../../rtl/wr_fft/wr_fft_checker.sv
../../rtl/wr_fft/wr_fft_bind.sv
tb_search.sv

-F ../../rtl/common.f
-F ../../rtl/common_sim.f
-F ../../rtl/wr_acqbuf/wr_acqbuf.f
../../rtl/wr_acqbuf/wr_acqbuf_checker.sv
../../rtl/wr_acqbuf/wr_acqbuf_bind.sv
tb_acqbuf.sv

// Combined tracker testbench
-F ../../rtl/common.f
-F ../../rtl/common_sim.f
-F ../../rtl/wr_trk/wr_trk.f
../../rtl/wr_trk/wr_trk_checker.sv
../../rtl/wr_trk/wr_trk_bind.sv
tb_trk_comb.sv

-F ../../rtl/wr_top_sim.f
tb_top.sv

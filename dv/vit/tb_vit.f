// wr_vit testbench
-F ../../rtl/common.f
-F ../../rtl/common_sim.f
-F ../../rtl/wr_vit/wr_vit.f
../../rtl/wr_vit/wr_vit_checker.sv
../../rtl/wr_vit/wr_vit_bind.sv
tb_vit.sv

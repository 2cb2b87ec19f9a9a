// wr_vit testbench on the kit's SRAM macro models
-F ../common/cell_models/cell_models.f
-F ../../rtl/common.f
-F ../../rtl/common_sim.f
-F ../../rtl/wr_vit/wr_vit.f
../../rtl/wr_vit/wr_vit_checker.sv
../../rtl/wr_vit/wr_vit_bind.sv
tb_vit.sv

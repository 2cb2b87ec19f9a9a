-F ../../rtl/common.f
-F ../../rtl/common_sim.f
-F ../../rtl/wr_ddc/wr_ddc.f
../../rtl/wr_ddc/wr_ddc_checker.sv
../../rtl/wr_ddc/wr_ddc_bind.sv
tb_ddc.sv

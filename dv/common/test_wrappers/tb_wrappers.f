-F ../../../rtl/common.f
-F ../../../rtl/common_sim.f
tb_wrappers.sv
tb_wrappers_bind.sv

// Timing search testbench
-F ../../rtl/common.f
-F ../../rtl/common_sim.f
-F ../../rtl/wr_tsrch/wr_tsrch.f
../../rtl/wr_tsrch/wr_tsrch_checker.sv
../../rtl/wr_tsrch/wr_tsrch_bind.sv
tb_tsrch.sv

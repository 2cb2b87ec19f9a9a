// Timing search testbench with both lanes
-F ../../rtl/common.f
-F ../../rtl/common_sim.f
-F ../../rtl/wr_tsrch/wr_tsrch.f
../../rtl/wr_tsrch/wr_tsrch_checker.sv
../../rtl/wr_tsrch/wr_tsrch_bind.sv
tb_tsrch_lanes.sv

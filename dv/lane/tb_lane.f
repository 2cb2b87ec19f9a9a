// Tracking-lane testbench
-F ../../rtl/common.f
-F ../../rtl/common_sim.f
-F ../../rtl/wr_tsrch/wr_tsrch.f
../../rtl/wr_tsrch/wr_tsrch_checker.sv
../../rtl/wr_tsrch/wr_tsrch_bind.sv
../../rtl/wr_ddc/wr_ddc_gain.sv
-F ../../rtl/wr_trk/wr_trk.f
../../rtl/wr_trk/wr_trk_checker.sv
../../rtl/wr_trk/wr_trk_bind.sv
tb_lane.sv

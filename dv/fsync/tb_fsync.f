// wr_fsync testbench
-F ../../rtl/common.f
-F ../../rtl/common_sim.f
-F ../../rtl/wr_fsync/wr_fsync.f
../../rtl/wr_fsync/wr_fsync_checker.sv
../../rtl/wr_fsync/wr_fsync_bind.sv
tb_fsync.sv

// wr_fsync design files
wr_fsync.sv

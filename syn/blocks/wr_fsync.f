// Layout build of wr_fsync
-F ../../rtl/common.f
-F ../../rtl/wr_fsync/wr_fsync.f

// Layout build of wr_tsrch
-F ../../rtl/common.f
-F ../../rtl/wr_tsrch/wr_tsrch.f

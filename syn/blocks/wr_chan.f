// Layout build of wr_chan
-F ../../rtl/common.f
-F ../../rtl/wr_chan/wr_chan.f

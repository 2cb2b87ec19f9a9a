// Layout build of wr_trk
-F ../../rtl/common.f
-F ../../rtl/wr_trk/wr_trk.f

// Layout build of wr_ddc
-F ../../rtl/common.f
-F ../../rtl/wr_ddc/wr_ddc.f

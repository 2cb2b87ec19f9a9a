// Layout build of wr_vit
-F ../../rtl/common.f
-F ../../rtl/wr_vit/wr_vit.f

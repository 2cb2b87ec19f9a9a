// Layout build of wr_ingress
-F ../../rtl/common.f
-F ../../rtl/wr_ingress/wr_ingress.f

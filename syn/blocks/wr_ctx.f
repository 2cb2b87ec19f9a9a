// Layout build of wr_ctx
-F ../../rtl/common.f
-F ../../rtl/wr_ctx/wr_ctx.f

// Layout build of wr_regs
-F ../../rtl/common.f
-F ../../rtl/wr_regs/wr_regs.f

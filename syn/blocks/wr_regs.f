// Layout build of wr_regs
-F ../../rtl/common.f
../../rtl/wr_regs/wr_regs.sv

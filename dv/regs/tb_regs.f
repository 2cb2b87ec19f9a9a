-F ../../rtl/common.f
-F ../../rtl/common_sim.f
../../rtl/wr_regs/wr_regs.sv
../../rtl/wr_regs/wr_regs_checker.sv
../../rtl/wr_regs/wr_regs_bind.sv
tb_regs.sv

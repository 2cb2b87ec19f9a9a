// wr_regs design files
wr_regs_timebase.sv
wr_regs_node.sv
wr_regs.sv

// wr_node design files
wr_node.sv

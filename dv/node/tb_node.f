-F ../../rtl/common.f
-F ../../rtl/common_sim.f
-F ../../rtl/wr_node/wr_node.f
../../rtl/wr_node/wr_node_checker.sv
../../rtl/wr_node/wr_node_bind.sv
tb_node.sv

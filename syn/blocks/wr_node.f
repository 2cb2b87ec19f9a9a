// Layout build of wr_node
-F ../../rtl/common.f
-F ../../rtl/wr_node/wr_node.f

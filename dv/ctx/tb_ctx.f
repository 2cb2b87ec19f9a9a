-F ../../rtl/common.f
-F ../../rtl/common_sim.f
-F ../../rtl/wr_ctx/wr_ctx.f
-F ../../rtl/wr_ctx/wr_ctx_sim.f
tb_ctx.sv

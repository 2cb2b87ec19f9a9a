wr_ctx_pkg.sv
wr_ctx_record.sv
wr_ctx_update.sv
wr_ctx_write.sv
wr_ctx_result.sv
wr_ctx_status.sv
wr_ctx_core.sv
wr_ctx.sv

wr_ctx_checker.sv
wr_ctx_core_checker.sv
wr_ctx_bind.sv

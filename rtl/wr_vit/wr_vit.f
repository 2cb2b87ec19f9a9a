// wr_vit design files
wr_vit_acs.sv
wr_vit_trace.sv
wr_vit_payload.sv
wr_vit.sv

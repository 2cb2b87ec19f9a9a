# Commit atomicity of wr_ctx at CHANNELS = 2.
# prove: unbounded, by k-induction of depth 6 (a base case of 6 cycles from reset and an
#        induction step over 6 cycles).
# cover: a burst's record, an abort inside a burst, an adoption that clears a pending flag and
#        an adoption of combined settings, each within 30 cycles of reset.
# Run from the repository root.

[tasks]
prove
cover

[options]
prove:
mode prove
depth 6
timeout 900
--
cover:
mode cover
depth 30
timeout 900
--

[engines]
smtbmc yices

[script]
read_slang --top wr_ctx_formal wr_pkg.sv wr_sram_pkg.sv wr_frame_if.sv wr_token_if.sv wr_detect_if.sv wr_event_if.sv wr_record_if.sv wr_node_update_if.sv wr_host_if.sv wr_fifo.sv wr_ram_1p.sv wr_ram_2p.sv wr_sram_1p_tile.sv wr_sram_2p_tile.sv wr_sram_1p_array.sv wr_sram_2p_array.sv wr_ctx_pkg.sv wr_ctx_record.sv wr_ctx_update.sv wr_ctx_write.sv wr_ctx_result.sv wr_ctx_status.sv wr_ctx_core.sv wr_ctx.sv wr_ctx_props.sv wr_ctx_props_bind.sv wr_ctx_formal.sv
prep -top wr_ctx_formal

[files]
rtl/common/wr_pkg.sv
rtl/common/sram/wr_sram_pkg.sv
rtl/common/wr_frame_if.sv
rtl/common/wr_token_if.sv
rtl/common/wr_detect_if.sv
rtl/common/wr_event_if.sv
rtl/common/wr_record_if.sv
rtl/common/wr_node_update_if.sv
rtl/common/wr_host_if.sv
rtl/common/wr_fifo.sv
rtl/common/wr_ram_1p.sv
rtl/common/wr_ram_2p.sv
rtl/common/sram/wr_sram_1p_tile.sv
rtl/common/sram/wr_sram_2p_tile.sv
rtl/common/sram/wr_sram_1p_array.sv
rtl/common/sram/wr_sram_2p_array.sv
rtl/wr_ctx/wr_ctx_pkg.sv
rtl/wr_ctx/wr_ctx_record.sv
rtl/wr_ctx/wr_ctx_update.sv
rtl/wr_ctx/wr_ctx_write.sv
rtl/wr_ctx/wr_ctx_result.sv
rtl/wr_ctx/wr_ctx_status.sv
rtl/wr_ctx/wr_ctx_core.sv
rtl/wr_ctx/wr_ctx.sv
formal/ctx/wr_ctx_props.sv
formal/ctx/wr_ctx_props_bind.sv
formal/ctx/wr_ctx_formal.sv

# Equivalence of mutant M60

# The mutant sets the write stage's default of token_aid_active to 1 instead of 0. The result
# stage loads its token register from token_aid_active only in a cycle with token_make set, and
# the one assignment that sets token_make also assigns token_aid_active, so the next state of every
# register is the same function in both designs. The net and token_make are kept out of the match points,
# so that the token register's partition holds that relation, and every partition is identical
# logic between match points. The RAM wrappers are black boxes on both sides, because the mutant does not touch
# them and their ports are compared by name. wr_ctx_ports, from the proof of M28, gives wr_ctx
# plain ports.

[gold]
read_slang --top wr_ctx_ports --blackboxed-module wr_ram_1p --blackboxed-module wr_ram_2p rtl/common/wr_pkg.sv rtl/common/sram/wr_sram_pkg.sv rtl/common/wr_frame_if.sv rtl/common/wr_token_if.sv rtl/common/wr_detect_if.sv rtl/common/wr_event_if.sv rtl/common/wr_record_if.sv rtl/common/wr_node_update_if.sv rtl/common/wr_host_if.sv rtl/common/wr_fifo.sv rtl/common/wr_ram_1p.sv rtl/common/wr_ram_2p.sv rtl/common/sram/wr_sram_1p_tile.sv rtl/common/sram/wr_sram_2p_tile.sv rtl/common/sram/wr_sram_1p_array.sv rtl/common/sram/wr_sram_2p_array.sv rtl/wr_ctx/wr_ctx_pkg.sv rtl/wr_ctx/wr_ctx_record.sv rtl/wr_ctx/wr_ctx_update.sv rtl/wr_ctx/wr_ctx_write.sv rtl/wr_ctx/wr_ctx_result.sv rtl/wr_ctx/wr_ctx_status.sv rtl/wr_ctx/wr_ctx_core.sv rtl/wr_ctx/wr_ctx.sv dv/mutants/equiv/M28/wr_ctx_ports.sv
prep -top wr_ctx_ports
flatten

[gate]
read_slang --top wr_ctx_ports --blackboxed-module wr_ram_1p --blackboxed-module wr_ram_2p rtl/common/wr_pkg.sv rtl/common/sram/wr_sram_pkg.sv rtl/common/wr_frame_if.sv rtl/common/wr_token_if.sv rtl/common/wr_detect_if.sv rtl/common/wr_event_if.sv rtl/common/wr_record_if.sv rtl/common/wr_node_update_if.sv rtl/common/wr_host_if.sv rtl/common/wr_fifo.sv rtl/common/wr_ram_1p.sv rtl/common/wr_ram_2p.sv rtl/common/sram/wr_sram_1p_tile.sv rtl/common/sram/wr_sram_2p_tile.sv rtl/common/sram/wr_sram_1p_array.sv rtl/common/sram/wr_sram_2p_array.sv rtl/wr_ctx/wr_ctx_pkg.sv rtl/wr_ctx/wr_ctx_record.sv rtl/wr_ctx/wr_ctx_update.sv build/mutants_equiv/M60/wr_ctx_write.sv rtl/wr_ctx/wr_ctx_result.sv rtl/wr_ctx/wr_ctx_status.sv rtl/wr_ctx/wr_ctx_core.sv rtl/wr_ctx/wr_ctx.sv dv/mutants/equiv/M28/wr_ctx_ports.sv
prep -top wr_ctx_ports
flatten

[collect wr_ctx_ports]
join *

# The net that differs and the token flag that decides when it is read, so that the token
# register's partition takes both from the same logic
[match wr_ctx_ports]
gold-nomatch u_ctx.u_core.token_aid_active,u_ctx.u_core.u_write.token_aid_active,u_ctx.u_core.u_result.token_aid_active,u_ctx.u_core.token_make,u_ctx.u_core.u_write.token_make,u_ctx.u_core.u_result.token_make
gate-nomatch u_ctx.u_core.token_aid_active,u_ctx.u_core.u_write.token_aid_active,u_ctx.u_core.u_result.token_aid_active,u_ctx.u_core.token_make,u_ctx.u_core.u_write.token_make,u_ctx.u_core.u_result.token_make

[strategy identical]
use sat
depth 2
timeout 60

[strategy wide]
use sby
engine smtbmc bitwuzla
depth 2

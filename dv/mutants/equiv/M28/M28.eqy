# Equivalence of mutant M28

# The mutant reads the burst RAM in cycles without an operation. That changes only the RAM's read
# register, which reaches the token and record data, and the queues store that data only with a
# push. A push follows an operation that read the RAM one cycle before, in both designs, so the
# queues hold the same entries. The read register, the data it drives, the push flags and the
# write-stage decisions that imply them are kept out of the match points, so that the queue
# entries' partition holds that relation, and k-induction proves it. Every other partition is
# identical logic between match points. wr_ctx_ports gives wr_ctx plain ports.

[gold]
read_slang --top wr_ctx_ports rtl/common/wr_pkg.sv rtl/common/sram/wr_sram_pkg.sv rtl/common/wr_frame_if.sv rtl/common/wr_token_if.sv rtl/common/wr_detect_if.sv rtl/common/wr_event_if.sv rtl/common/wr_record_if.sv rtl/common/wr_node_update_if.sv rtl/common/wr_host_if.sv rtl/common/wr_fifo.sv rtl/common/wr_ram_1p.sv rtl/common/wr_ram_2p.sv rtl/common/sram/wr_sram_1p_tile.sv rtl/common/sram/wr_sram_2p_tile.sv rtl/common/sram/wr_sram_1p_array.sv rtl/common/sram/wr_sram_2p_array.sv rtl/wr_ctx/wr_ctx_pkg.sv rtl/wr_ctx/wr_ctx_record.sv rtl/wr_ctx/wr_ctx_update.sv rtl/wr_ctx/wr_ctx_write.sv rtl/wr_ctx/wr_ctx_result.sv rtl/wr_ctx/wr_ctx_status.sv rtl/wr_ctx/wr_ctx_core.sv rtl/wr_ctx/wr_ctx.sv dv/mutants/equiv/M28/wr_ctx_ports.sv
prep -top wr_ctx_ports
flatten
memory_map

[gate]
read_slang --top wr_ctx_ports rtl/common/wr_pkg.sv rtl/common/sram/wr_sram_pkg.sv rtl/common/wr_frame_if.sv rtl/common/wr_token_if.sv rtl/common/wr_detect_if.sv rtl/common/wr_event_if.sv rtl/common/wr_record_if.sv rtl/common/wr_node_update_if.sv rtl/common/wr_host_if.sv rtl/common/wr_fifo.sv rtl/common/wr_ram_1p.sv rtl/common/wr_ram_2p.sv rtl/common/sram/wr_sram_1p_tile.sv rtl/common/sram/wr_sram_2p_tile.sv rtl/common/sram/wr_sram_1p_array.sv rtl/common/sram/wr_sram_2p_array.sv rtl/wr_ctx/wr_ctx_pkg.sv rtl/wr_ctx/wr_ctx_record.sv rtl/wr_ctx/wr_ctx_update.sv build/mutants_equiv/M28/wr_ctx_write.sv rtl/wr_ctx/wr_ctx_result.sv rtl/wr_ctx/wr_ctx_status.sv rtl/wr_ctx/wr_ctx_core.sv rtl/wr_ctx/wr_ctx.sv dv/mutants/equiv/M28/wr_ctx_ports.sv
prep -top wr_ctx_ports
flatten
memory_map

[collect wr_ctx_ports]
join *

# Nets that differ, and the decisions that tie them to a push
[match wr_ctx_ports]
gold-nomatch u_ctx.u_core.burst_write,u_ctx.u_core.u_write.burst_write,u_ctx.u_core.u_burst_ram.we,u_ctx.u_core.token_make,u_ctx.u_core.u_write.token_make,u_ctx.u_core.u_result.token_make,u_ctx.u_core.record_make,u_ctx.u_core.u_write.record_make,u_ctx.u_core.u_result.record_make,u_ctx.u_core.record_fill,u_ctx.u_core.u_write.record_fill,u_ctx.u_core.u_result.record_fill,u_ctx.u_core.burst_read,u_ctx.u_core.u_write.burst_read,u_ctx.u_core.u_burst_ram.en,u_ctx.u_core.u_burst_ram.rdata,u_ctx.u_core.burst_rdata,u_ctx.u_core.u_result.burst_rdata,u_ctx.u_core.u_result.burst
gate-nomatch u_ctx.u_core.burst_write,u_ctx.u_core.u_write.burst_write,u_ctx.u_core.u_burst_ram.we,u_ctx.u_core.token_make,u_ctx.u_core.u_write.token_make,u_ctx.u_core.u_result.token_make,u_ctx.u_core.record_make,u_ctx.u_core.u_write.record_make,u_ctx.u_core.u_result.record_make,u_ctx.u_core.record_fill,u_ctx.u_core.u_write.record_fill,u_ctx.u_core.u_result.record_fill,u_ctx.u_core.burst_read,u_ctx.u_core.u_write.burst_read,u_ctx.u_core.u_burst_ram.en,u_ctx.u_core.u_burst_ram.rdata,u_ctx.u_core.burst_rdata,u_ctx.u_core.u_result.burst_rdata,u_ctx.u_core.u_result.burst
gold-nomatch u_ctx.u_core.token_data,u_ctx.u_core.u_result.token_data,u_ctx.token_data,u_ctx.u_token_queue.in_data
gate-nomatch u_ctx.u_core.token_data,u_ctx.u_core.u_result.token_data,u_ctx.token_data,u_ctx.u_token_queue.in_data
gold-nomatch u_ctx.u_core.record_data,u_ctx.u_core.u_result.record_data,u_ctx.record_data,u_ctx.u_record.push_data,u_ctx.u_record.u_queue.in_data
gate-nomatch u_ctx.u_core.record_data,u_ctx.u_core.u_result.record_data,u_ctx.record_data,u_ctx.u_record.push_data,u_ctx.u_record.u_queue.in_data
gold-nomatch u_ctx.u_core.u_result.s3_token_valid,u_ctx.token_push,u_ctx.u_core.token_push,u_ctx.u_core.u_result.token_push,u_ctx.u_token_queue.in_valid,u_ctx.u_token_queue.push
gate-nomatch u_ctx.u_core.u_result.s3_token_valid,u_ctx.token_push,u_ctx.u_core.token_push,u_ctx.u_core.u_result.token_push,u_ctx.u_token_queue.in_valid,u_ctx.u_token_queue.push
gold-nomatch u_ctx.u_core.u_result.s3_record_valid,u_ctx.u_core.u_result.s3_record_fill,u_ctx.record_push,u_ctx.u_core.record_push,u_ctx.u_core.u_result.record_push,u_ctx.u_record.push,u_ctx.u_record.u_queue.in_valid,u_ctx.u_record.u_queue.push
gate-nomatch u_ctx.u_core.u_result.s3_record_valid,u_ctx.u_core.u_result.s3_record_fill,u_ctx.record_push,u_ctx.u_core.record_push,u_ctx.u_core.u_result.record_push,u_ctx.u_record.push,u_ctx.u_record.u_queue.in_valid,u_ctx.u_record.u_queue.push

# One partition for the queue entries, one for the burst RAM's words
[partition wr_ctx_ports]
merge u_ctx.u_token_queue.entries*,u_ctx.u_record.u_queue.entries*
name queues u_ctx.u_token_queue.entries[0]
merge u_ctx.u_core.u_burst_ram.g_flops.mem*
name burst_ram u_ctx.u_core.u_burst_ram.g_flops.mem[0]

[strategy queues]
apply wr_ctx_ports.queues
use sby
engine smtbmc bitwuzla
depth 3

# The RAM words and their write decoder go straight to the word-level solver, because SAT does not
# finish them. Induction closes at depth 1, which took about 15 % less time than depth 2.
[strategy memories]
apply wr_ctx_ports.burst_ram
apply wr_ctx_ports.u_ctx.u_core.words
use sby
engine smtbmc bitwuzla
depth 1

# Identical logic, with a word-level solver for what SAT does not finish
[strategy identical]
noapply wr_ctx_ports.queues
noapply wr_ctx_ports.burst_ram
noapply wr_ctx_ports.u_ctx.u_core.words
apply *
use sat
depth 2
timeout 20

[strategy wide]
noapply wr_ctx_ports.queues
noapply wr_ctx_ports.burst_ram
noapply wr_ctx_ports.u_ctx.u_core.words
apply *
use sby
engine smtbmc bitwuzla
depth 2

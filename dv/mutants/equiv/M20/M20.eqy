# Equivalence of mutant M20

# The mutant sets out_held of wr_ctx_record in reset instead of clearing it. out_held is read only
# together with out_valid, which leaves reset clear, and the first load that sets out_valid writes
# out_held as well. out_held is kept out of the match points, and the port flags and held flags
# that read it form one partition. k-induction cannot close it, because an unreachable state can
# hide the difference while the port is stalled, so PDR proves it from reset. Every other partition
# is identical logic between match points.

[gold]
read_slang --top wr_ctx_record rtl/common/wr_pkg.sv rtl/common/wr_fifo.sv rtl/wr_ctx/wr_ctx_pkg.sv rtl/wr_ctx/wr_ctx_record.sv
prep -top wr_ctx_record
memory_map

[gate]
read_slang --top wr_ctx_record rtl/common/wr_pkg.sv rtl/common/wr_fifo.sv rtl/wr_ctx/wr_ctx_pkg.sv build/mutants_equiv/M20/wr_ctx_record.sv
prep -top wr_ctx_record
memory_map

[collect wr_ctx_record]
join *

# Net that differs
[match wr_ctx_record]
gold-nomatch out_held
gate-nomatch out_held

# Port and held flags that read it
[partition wr_ctx_record]
merge out_valid,held_valid,held_waiting,held_any,held_pick,handshake
name control out_valid

[strategy control]
apply wr_ctx_record.control
use sby
engine abc pdr

# Identical logic, with a word-level solver for what SAT does not finish
[strategy identical]
noapply wr_ctx_record.control
apply *
use sat
depth 2
timeout 20

[strategy wide]
noapply wr_ctx_record.control
apply *
use sby
engine smtbmc bitwuzla
depth 2

# Equivalence of mutant M42

# The mutant sets frames.bank in reset instead of clearing it. The frame interface gives the field a
# meaning only with frames.done, and every consumer takes it with the pulse. frames.done leaves
# reset clear, and the cycle that sets it also loads the field in both designs. wr_chan_ports gives
# wr_chan plain ports, passes the field on only with frames.done and the pulse itself a cycle late,
# so that no port is an alias of the pulse. The field and the pulse are kept out of the match
# points, so the partition of the port holds the pulse and the load, and k-induction proves it.
# Every other partition is identical logic between match points.

[gold]
read_slang --top wr_chan_ports rtl/common/wr_pkg.sv rtl/common/sram/wr_sram_pkg.sv rtl/common/wr_sample_if.sv rtl/common/wr_frame_if.sv rtl/common/wr_mult.sv rtl/common/wr_ram_1p.sv rtl/common/wr_ram_2p.sv rtl/common/sram/wr_sram_1p_tile.sv rtl/common/sram/wr_sram_2p_tile.sv rtl/common/sram/wr_sram_1p_array.sv rtl/common/sram/wr_sram_2p_array.sv rtl/wr_chan/wr_chan_tables_pkg.sv rtl/wr_chan/wr_chan_intake.sv rtl/wr_chan/wr_chan_pair.sv rtl/wr_chan/wr_chan_filter.sv rtl/wr_chan/wr_chan_fft.sv rtl/wr_chan/wr_chan.sv dv/mutants/equiv/M42/wr_chan_ports.sv
prep -top wr_chan_ports
flatten
memory_map

[gate]
read_slang --top wr_chan_ports rtl/common/wr_pkg.sv rtl/common/sram/wr_sram_pkg.sv rtl/common/wr_sample_if.sv rtl/common/wr_frame_if.sv rtl/common/wr_mult.sv rtl/common/wr_ram_1p.sv rtl/common/wr_ram_2p.sv rtl/common/sram/wr_sram_1p_tile.sv rtl/common/sram/wr_sram_2p_tile.sv rtl/common/sram/wr_sram_1p_array.sv rtl/common/sram/wr_sram_2p_array.sv rtl/wr_chan/wr_chan_tables_pkg.sv rtl/wr_chan/wr_chan_intake.sv rtl/wr_chan/wr_chan_pair.sv rtl/wr_chan/wr_chan_filter.sv rtl/wr_chan/wr_chan_fft.sv build/mutants_equiv/M42/wr_chan.sv dv/mutants/equiv/M42/wr_chan_ports.sv
prep -top wr_chan_ports
flatten
memory_map

[collect wr_chan_ports]
join *

# Net that differs, and the pulse that qualifies it
[match wr_chan_ports]
gold-nomatch frames.bank,frames.done
gate-nomatch frames.bank,frames.done

# One partition for each memory's words
[partition wr_chan_ports]
merge u_chan.u_history.g_flops.mem*
name history u_chan.u_history.g_flops.mem[0]
merge u_chan.u_history_b.g_flops.mem*
name history_b u_chan.u_history_b.g_flops.mem[0]
merge u_chan.u_output.g_flops.mem*
name output u_chan.u_output.g_flops.mem[0]

# Identical logic, with a word-level solver for what SAT does not finish
[strategy identical]
use sat
depth 2
timeout 20

[strategy wide]
use sby
engine smtbmc bitwuzla
depth 2

# At most three frames of wr_chan wait for their announcement, at full size.
# prove: unbounded, by k-induction of depth 2 (a base case of 2 cycles from reset and an
#        induction step over 2 cycles). The proof checks a concurrent assertion a cycle after it
#        samples it, so the induction step goes from one cycle of wr_chan to the next.
# Run from the repository root.

[tasks]
prove

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top wr_chan_formal wr_pkg.sv wr_sram_pkg.sv wr_sample_if.sv wr_frame_if.sv wr_mult.sv wr_ram_1p.sv wr_ram_2p.sv wr_sram_1p_tile.sv wr_sram_2p_tile.sv wr_sram_1p_array.sv wr_sram_2p_array.sv wr_chan_tables_pkg.sv wr_chan_intake.sv wr_chan_pair.sv wr_chan_filter.sv wr_chan_fft.sv wr_chan.sv wr_chan_due_props.sv wr_chan_due_props_bind.sv wr_chan_formal.sv
prep -top wr_chan_formal

[files]
rtl/common/wr_pkg.sv
rtl/common/sram/wr_sram_pkg.sv
rtl/common/wr_sample_if.sv
rtl/common/wr_frame_if.sv
rtl/common/wr_mult.sv
rtl/common/wr_ram_1p.sv
rtl/common/wr_ram_2p.sv
rtl/common/sram/wr_sram_1p_tile.sv
rtl/common/sram/wr_sram_2p_tile.sv
rtl/common/sram/wr_sram_1p_array.sv
rtl/common/sram/wr_sram_2p_array.sv
rtl/wr_chan/wr_chan_tables_pkg.sv
rtl/wr_chan/wr_chan_intake.sv
rtl/wr_chan/wr_chan_pair.sv
rtl/wr_chan/wr_chan_filter.sv
rtl/wr_chan/wr_chan_fft.sv
rtl/wr_chan/wr_chan.sv
rtl/wr_chan/wr_chan_due_props.sv
rtl/wr_chan/wr_chan_due_props_bind.sv
formal/chan/wr_chan_formal.sv

# Equivalence of mutant M41

# The mutant adds a third bank to the generate loop of wr_fft_lane. Its port signals index past
# the two-entry arrays, so it reads undefined enables and its read data lands nowhere. The bank
# drives nothing and is removed, and every partition is identical logic between match points.

[gold]
read_slang --top wr_fft_lane rtl/common/wr_pkg.sv rtl/common/sram/wr_sram_pkg.sv rtl/common/wr_ram_2p.sv rtl/common/sram/wr_sram_2p_tile.sv rtl/common/sram/wr_sram_2p_array.sv rtl/wr_fft/wr_fft_pkg.sv rtl/common/wr_mult.sv rtl/wr_fft/wr_fft_butterfly.sv rtl/wr_fft/wr_fft_lane.sv
prep -top wr_fft_lane
flatten
memory_map

[gate]
read_slang --top wr_fft_lane -Wno-error=index-oob rtl/common/wr_pkg.sv rtl/common/sram/wr_sram_pkg.sv rtl/common/wr_ram_2p.sv rtl/common/sram/wr_sram_2p_tile.sv rtl/common/sram/wr_sram_2p_array.sv rtl/wr_fft/wr_fft_pkg.sv rtl/common/wr_mult.sv rtl/wr_fft/wr_fft_butterfly.sv build/mutants_equiv/M41/wr_fft_lane.sv
prep -top wr_fft_lane
flatten
memory_map

[collect wr_fft_lane]
join *

[strategy identical]
use sat
depth 2
timeout 20

[strategy wide]
use sby
engine smtbmc bitwuzla
depth 2

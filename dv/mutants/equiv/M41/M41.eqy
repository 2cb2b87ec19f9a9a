# Equivalence of mutant M41

# The mutant adds a third bank to the generate loop of wr_fft_lane. Its port signals index past the
# two-entry arrays, so it reads undefined enables and its read data lands nowhere. The bank drives
# nothing and is removed, and every partition is identical logic between match points. The RAM
# wrapper wr_ram_2p is a black box on both sides, because mapping the two 1,024-word banks into
# flops made the proof take ten minutes. The black box does not narrow the proof, because the mutant
# does not touch the wrapper, the two banks are the same instances on both sides, every input port
# of each bank is compared by name as an output of the lane logic, and their read data enters both
# designs as the same free input.

[gold]
read_slang --top wr_fft_lane --blackboxed-module wr_ram_2p rtl/common/wr_pkg.sv rtl/common/sram/wr_sram_pkg.sv rtl/common/wr_ram_2p.sv rtl/common/sram/wr_sram_2p_tile.sv rtl/common/sram/wr_sram_2p_array.sv rtl/wr_fft/wr_fft_pkg.sv rtl/common/wr_mult.sv rtl/wr_fft/wr_fft_butterfly.sv rtl/wr_fft/wr_fft_lane.sv
prep -top wr_fft_lane
memory_map

[gate]
read_slang --top wr_fft_lane --blackboxed-module wr_ram_2p -Wno-error=index-oob rtl/common/wr_pkg.sv rtl/common/sram/wr_sram_pkg.sv rtl/common/wr_ram_2p.sv rtl/common/sram/wr_sram_2p_tile.sv rtl/common/sram/wr_sram_2p_array.sv rtl/wr_fft/wr_fft_pkg.sv rtl/common/wr_mult.sv rtl/wr_fft/wr_fft_butterfly.sv build/mutants_equiv/M41/wr_fft_lane.sv
prep -top wr_fft_lane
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

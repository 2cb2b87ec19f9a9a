# Equivalence of mutant M33

# The mutant inverts the combiner's busy flag. The tracker leaves busy open, so the proof compares
# wr_trk_combine inside wr_trk_combine_open, which connects every other port the same way. busy is
# removed in both designs, and every partition is identical logic between match points.

[gold]
read_slang --top wr_trk_combine_open rtl/common/wr_pkg.sv rtl/common/sram/wr_sram_pkg.sv rtl/common/wr_fifo.sv rtl/common/wr_ram_2p.sv rtl/common/sram/wr_sram_2p_tile.sv rtl/common/sram/wr_sram_2p_array.sv rtl/wr_trk/wr_trk_pkg.sv rtl/common/wr_mult.sv rtl/wr_trk/wr_trk_cosine_rom.sv rtl/wr_trk/wr_trk_recip_rom.sv rtl/wr_trk/wr_trk_gain_rom.sv rtl/wr_trk/wr_trk_power_rom.sv rtl/wr_trk/wr_trk_arctan_rom.sv rtl/wr_trk/wr_trk_recip.sv rtl/wr_trk/wr_trk_combine_math.sv rtl/wr_trk/wr_trk_combine.sv dv/mutants/equiv/M33/wr_trk_combine_open.sv
prep -top wr_trk_combine_open
flatten
memory_map

[gate]
read_slang --top wr_trk_combine_open rtl/common/wr_pkg.sv rtl/common/sram/wr_sram_pkg.sv rtl/common/wr_fifo.sv rtl/common/wr_ram_2p.sv rtl/common/sram/wr_sram_2p_tile.sv rtl/common/sram/wr_sram_2p_array.sv rtl/wr_trk/wr_trk_pkg.sv rtl/common/wr_mult.sv rtl/wr_trk/wr_trk_cosine_rom.sv rtl/wr_trk/wr_trk_recip_rom.sv rtl/wr_trk/wr_trk_gain_rom.sv rtl/wr_trk/wr_trk_power_rom.sv rtl/wr_trk/wr_trk_arctan_rom.sv rtl/wr_trk/wr_trk_recip.sv rtl/wr_trk/wr_trk_combine_math.sv build/mutants_equiv/M33/wr_trk_combine.sv dv/mutants/equiv/M33/wr_trk_combine_open.sv
prep -top wr_trk_combine_open
flatten
memory_map

[collect wr_trk_combine_open]
join *

# Identical logic, with a word-level solver for what SAT does not finish
[strategy identical]
use sat
depth 2
timeout 20

[strategy wide]
use sby
engine smtbmc bitwuzla
depth 2

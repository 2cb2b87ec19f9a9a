# Equivalence of mutant M46

# The mutant sets lane1_read_hit_held of wr_acqbuf in reset instead of clearing it. The flag is
# loaded in every cycle out of reset, so only the lane 1 read data of the first cycle after reset
# can differ, and rd_valid is low with it because read_issued leaves reset clear. The transform
# takes the read data only with rd_valid, so wr_acqbuf_ports gives lane 1's data as zero while
# rd_valid is low, and puts rd_valid on the same port. The flag, the read data register, rd_valid
# and read_issued are kept out of the match points, so that one partition holds the whole path
# from reset to the port, and PDR proves it from reset.
#
# wr_acqbuf is the smallest module that holds the flag. Its two rings of 24,576 words are too
# large to map into flops, so wr_ram_1p is a black box on both sides. The instances are the same,
# their read data are shared match points, and their inputs are compared like every other net, so
# the rings see the same operations in both designs. Every other partition is identical logic
# between match points.

[gold]
read_slang --top wr_acqbuf_ports --blackboxed-module wr_ram_1p rtl/common/wr_pkg.sv rtl/common/sram/wr_sram_pkg.sv rtl/common/wr_tap_if.sv rtl/common/wr_window_if.sv rtl/common/wr_fifo.sv rtl/common/wr_ram_1p.sv rtl/wr_acqbuf/wr_acqbuf.sv dv/mutants/equiv/M46/wr_acqbuf_ports.sv
prep -top wr_acqbuf_ports
flatten
memory_map

[gate]
read_slang --top wr_acqbuf_ports --blackboxed-module wr_ram_1p rtl/common/wr_pkg.sv rtl/common/sram/wr_sram_pkg.sv rtl/common/wr_tap_if.sv rtl/common/wr_window_if.sv rtl/common/wr_fifo.sv rtl/common/wr_ram_1p.sv build/mutants_equiv/M46/wr_acqbuf.sv dv/mutants/equiv/M46/wr_acqbuf_ports.sv
prep -top wr_acqbuf_ports
flatten
memory_map

[collect wr_acqbuf_ports]
join *

# Nets that differ, the valid flags that gate them, and the wrapper's copies of the ports
[match wr_acqbuf_ports]
gold-nomatch u_acqbuf.lane1_read_hit_held,u_acqbuf.lane1_read_merged,u_acqbuf.windows.rd_data_lane1,windows.rd_data_lane1,u_acqbuf.read_issued,u_acqbuf.windows.rd_valid,windows.rd_valid,taps.*,windows.*
gate-nomatch u_acqbuf.lane1_read_hit_held,u_acqbuf.lane1_read_merged,u_acqbuf.windows.rd_data_lane1,windows.rd_data_lane1,u_acqbuf.read_issued,u_acqbuf.windows.rd_valid,windows.rd_valid,taps.*,windows.*

# Lane 1's read data with rd_valid
[strategy lane1]
apply wr_acqbuf_ports.rd_lane1
use sby
engine abc pdr

# Identical logic, with a word-level solver for what SAT does not finish
[strategy identical]
noapply wr_acqbuf_ports.rd_lane1
apply *
use sat
depth 2
timeout 20

[strategy wide]
noapply wr_acqbuf_ports.rd_lane1
apply *
use sby
engine smtbmc bitwuzla
depth 2

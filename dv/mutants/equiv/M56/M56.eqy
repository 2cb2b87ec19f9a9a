# Equivalence of mutant M56

# The mutant casts the 1 that is shifted into the window length to POINT_W - 1 bits instead of
# POINT_W + 1. The shift takes its width from the assignment, so the operand is widened to the
# POINT_W + 1 bits of points before the shift and the result is the same for every log2_points.

[gold]
read_slang --top wr_fft_aided_peak rtl/common/wr_pkg.sv rtl/wr_fft/wr_fft_pkg.sv rtl/wr_fft/wr_fft_aided_peak.sv
prep -top wr_fft_aided_peak

[gate]
read_slang --top wr_fft_aided_peak rtl/common/wr_pkg.sv rtl/wr_fft/wr_fft_pkg.sv build/mutants_equiv/M56/wr_fft_aided_peak.sv
prep -top wr_fft_aided_peak

[collect wr_fft_aided_peak]
join *

[strategy identical]
use sat
depth 2
timeout 20

[strategy wide]
use sby
engine smtbmc bitwuzla
depth 2

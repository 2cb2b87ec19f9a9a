#!/bin/sh
# Mutated copy of wr_fft_lane.sv for row M41, in the folder given
exec python3 dv/mutants/equiv/mutate.py M41 "$1"

#!/bin/sh
# Mutated copy of wr_fft_aided_peak.sv for row M56, in the folder given
exec python3 dv/mutants/equiv/mutate.py M56 "$1"

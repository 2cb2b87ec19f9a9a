#!/bin/sh
# Mutated copy of wr_trk_combine.sv for row M33, in the folder given
exec python3 dv/mutants/equiv/mutate.py M33 "$1"

#!/bin/sh
# Mutated copy of wr_acqbuf.sv for row M46, in the folder given
exec python3 dv/mutants/equiv/mutate.py M46 "$1"

#!/bin/sh
# Mutated copy of wr_vit_acs.sv for row M10, in the folder given
exec python3 dv/mutants/equiv/mutate.py M10 "$1"

#!/bin/sh
# Mutated copy of wr_chan.sv for row M45, in the folder given
exec python3 dv/mutants/equiv/mutate.py M45 "$1"

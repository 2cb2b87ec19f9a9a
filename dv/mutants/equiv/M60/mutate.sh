#!/bin/sh
# Mutated copy of wr_ctx_write.sv for row M60, in the folder given
exec python3 dv/mutants/equiv/mutate.py M60 "$1"

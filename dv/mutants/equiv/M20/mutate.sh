#!/bin/sh
# Mutated copy of wr_ctx_record.sv for row M20, in the folder given
exec python3 dv/mutants/equiv/mutate.py M20 "$1"

// Symbol timing search
wr_tsrch_mult.sv
wr_tsrch.sv

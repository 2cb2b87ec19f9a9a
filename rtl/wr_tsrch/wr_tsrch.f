// Symbol timing search
wr_tsrch.sv

// Symbol timing search
wr_tsrch_energy.sv
wr_tsrch_metric.sv
wr_tsrch.sv

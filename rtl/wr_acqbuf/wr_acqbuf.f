wr_acqbuf.sv

wr_chan_tables_pkg.sv
wr_chan_intake.sv
wr_chan_pair.sv
wr_chan_filter.sv
wr_chan_fft.sv
wr_chan.sv

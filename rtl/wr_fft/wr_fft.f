wr_fft_pkg.sv
wr_fft_twiddle_rom.sv
wr_fft_twiddle.sv
wr_fft_butterfly.sv
wr_fft_lane.sv
wr_fft_sqrt.sv
wr_fft_divider.sv
wr_fft_weight.sv
wr_fft_lane_peak.sv
wr_fft_aided_peak.sv
wr_fft_table.sv
wr_fft_engine.sv
wr_fft_finish.sv
wr_fft.sv

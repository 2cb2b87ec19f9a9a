wr_ddc_tables_pkg.sv
wr_ddc_pkg.sv
wr_ddc_nco.sv
wr_ddc_mixer.sv
wr_ddc_partial.sv
wr_ddc_chain.sv
wr_ddc_gain.sv
wr_ddc.sv

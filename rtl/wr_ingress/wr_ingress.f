wr_ingress_gain_pkg.sv
wr_ingress_dc.sv
wr_ingress_agc.sv
wr_ingress.sv
wr_ingress_b.sv

-F ../../rtl/common.f
-F ../../rtl/common_sim.f
-F ../../rtl/wr_ingress/wr_ingress.f
../../rtl/wr_ingress/wr_ingress_checker.sv
../../rtl/wr_ingress/wr_ingress_bind.sv
../../rtl/wr_ingress/wr_ingress_b_checker.sv
../../rtl/wr_ingress/wr_ingress_b_bind.sv
tb_ingress_b.sv

tb_selftest.sv

// Reset check on the synthesized netlist of wr_top
../../rtl/common/wr_pkg.sv

// Kit cells and SRAM macro models
$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_udp.v
$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_stdcell.v
../../dv/common/cell_models/wr_sram_1p_model.sv
../../dv/common/cell_models/wr_sram_2p_model.sv
../../dv/common/cell_models/wr_sram_macros.sv

// Netlist of make synth
../../build/synth/wr_top/wr_top.v

tb_reset_check.sv

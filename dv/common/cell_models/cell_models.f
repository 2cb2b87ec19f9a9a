// Simulation models of the kit cells that a build with WR_TECH_CELLS instantiates
+define+WR_TECH_CELLS
wr_sram_1p_model.sv
wr_sram_2p_model.sv
wr_sram_macros.sv
sg13g2_lgcp_1.sv

// Shared package and interfaces
common/wr_pkg.sv
common/sram/wr_sram_pkg.sv
common/wr_sample_if.sv
common/wr_frame_if.sv
common/wr_token_if.sv
common/wr_tap_if.sv
common/wr_window_if.sv
common/wr_detect_if.sv
common/wr_event_if.sv
common/wr_symbol_if.sv
common/wr_vitjob_if.sv
common/wr_payload_if.sv
common/wr_record_if.sv
common/wr_host_if.sv
common/wr_ring_if.sv
common/wr_node_update_if.sv
common/wr_node_host_if.sv

// Wrappers
common/wr_sync.sv
common/wr_clkgate.sv
common/wr_fifo.sv
common/wr_mult.sv
common/wr_ram_1p.sv
common/wr_ram_2p.sv

// SRAM macro arrays
common/sram/wr_sram_1p_tile.sv
common/sram/wr_sram_2p_tile.sv
common/sram/wr_sram_1p_array.sv
common/sram/wr_sram_2p_array.sv

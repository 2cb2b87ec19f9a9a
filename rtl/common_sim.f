// Checkers and binds of the shared wrappers
common/wr_handshake_checker.sv
common/wr_fifo_checker.sv
common/wr_fifo_bind.sv
common/wr_ram_2p_checker.sv
common/wr_ram_2p_bind.sv

// Handshake checks on both sides of the FIFO

bind tb_wrappers wr_handshake_checker #(
    .WIDTH(FIFO_WIDTH)
) u_fifo_in_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fifo_in_valid),
    .ready(fifo_in_ready),
    .data (fifo_in_data)
);

bind tb_wrappers wr_handshake_checker #(
    .WIDTH(FIFO_WIDTH)
) u_fifo_out_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fifo_out_valid),
    .ready(fifo_out_ready),
    .data (fifo_out_data)
);

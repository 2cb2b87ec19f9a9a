// Checker binds for wr_fifo

bind wr_fifo wr_fifo_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .pop      (pop),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .count    (count)
);

// Checker binds for wr_ram_2p

bind wr_ram_2p wr_ram_2p_checker #(
    .ADDR_W(ADDR_W)
) u_ram_2p_checker (
    .clk   (clk),
    .a_en  (a_en),
    .a_we  (a_we),
    .a_addr(a_addr),
    .b_en  (b_en),
    .b_we  (b_we),
    .b_addr(b_addr)
);

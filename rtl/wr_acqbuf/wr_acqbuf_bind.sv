// Checker binds of wr_acqbuf

bind wr_acqbuf wr_acqbuf_checker u_acqbuf_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .rd_en                   (windows.rd_en),
    .rd_word                 (windows.rd_word),
    .rd_valid                (windows.rd_valid),
    .post_window             (post_window),
    .request_ready           (request_ready),
    .accept_sample           (accept_sample),
    .pending_valid           (pending_valid),
    .capture_valid           (capture.valid),
    .capture_channel         (capture.channel),
    .quant_valid             (quant_slot.valid),
    .quant_first             (quant_slot.first),
    .quant_channel           (quant_slot.channel),
    .hop_end                 (hop_end),
    .context_write           (context_write),
    .scale                   (quant_context.scale),
    .scale_next_written      (context_next.scale),
    .quant_lane0_b           (quant_slot.lane0_b),
    .scale_b                 (quant_context.scale_b),
    .clear_valid             (windows.clear_valid),
    .lane1_scale             (quant_context.lane1_scale),
    .lane1_scale_next_written(context_next.lane1_scale),
    .request_combined        (new_request.combined),
    .request_lane1_present   (new_request.lane1_present)
);

bind wr_acqbuf wr_handshake_checker #(
    .WIDTH($bits(wr_pkg::window_req_t))
) u_request_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(windows.req_valid),
    .ready(windows.req_ready),
    .data (windows.req)
);

// DDC checker bind

bind wr_ddc wr_ddc_checker u_ddc_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .gate_enable      (gate_enable),
    .frames_done      (frames.done),
    .frames_bank      (frames.bank),
    .frames_frame     (frames.frame),
    .tokens_valid     (tokens.valid),
    .tokens_ready     (tokens.ready),
    .tokens_token     (tokens.token),
    .taps_valid       (taps.valid),
    .taps_bank        (taps.token.bank),
    .slot_active      (slot_active),
    .slot_cycle       (slot_cycle),
    .partial_busy     (partial_busy),
    .chain_busy       (chain_busy),
    .partial_read_en  (partial_read_en),
    .partial_write_en (partial_write_en),
    .partial_rounded_i(u_partial.rounded_i),
    .partial_rounded_q(u_partial.rounded_q),
    .slot_antenna     (slot_token.cfg.antenna),
    .lane1_busy       (lane1_partial_busy || lane1_chain_busy),
    .taps_antenna     (taps.token.cfg.antenna),
    .taps_lane1_valid (taps.lane1_valid),
    .taps_b_present   (bank_b_present[taps.token.bank])
);

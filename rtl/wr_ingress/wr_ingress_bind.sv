// Ingress checker binding

bind wr_ingress wr_ingress_checker #(
    .FIFO_DEPTH  (FIFO_DEPTH),
    .FIFO_COUNT_W(FIFO_COUNT_W)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_tready    (s_axis_tready),
    .samples_valid    (samples.valid),
    .samples_ready    (samples.ready),
    .samples_i        (samples.i),
    .samples_q        (samples.q),
    .samples_frame_end(samples.frame_end),
    .samples_stamp    (samples.stamp),
    .gained_valid     (gained_valid),
    .fifo_count       (fifo_count),
    .overflow_event   (overflow_event),
    .level_update     (u_agc.level_update),
    .agc_freeze       (global_cfg.agc_freeze),
    .gain_target      (global_cfg.gain_target),
    .gain_level       (gain_level),
    .power_level      (power_level)
);

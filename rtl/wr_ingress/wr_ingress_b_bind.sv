// Antenna B front-end checker binding

bind wr_ingress_b wr_ingress_b_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .b_enable      (global_cfg.b_enable),
    .s_axis_tready (s_axis_tready),
    .front_rst_n   (front_rst_n),
    .gate_enable   (gate_enable),
    .samples_valid (samples.valid),
    .overflow_event(overflow_event),
    .power_level   (power_level),
    .gain_level    (gain_level)
);

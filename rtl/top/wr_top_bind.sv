// Handshake checkers on the unit boundaries

bind wr_top wr_handshake_checker #(
    .WIDTH($bits(wr_pkg::token_t))
) u_token_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(tokens.valid),
    .ready(tokens.ready),
    .data (tokens.token)
);

bind wr_top wr_handshake_checker #(
    .WIDTH($bits(wr_pkg::window_req_t))
) u_window_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(windows.req_valid),
    .ready(windows.req_ready),
    .data (windows.req)
);

bind wr_top wr_handshake_checker #(
    .WIDTH($bits(wr_pkg::detection_t))
) u_detection_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(detections.valid),
    .ready(detections.ready),
    .data (detections.result)
);

bind wr_top wr_handshake_checker #(
    .WIDTH($bits(wr_pkg::event_t))
) u_tsrch_event_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(tsrch_events.valid),
    .ready(tsrch_events.ready),
    .data (tsrch_events.event_word)
);

bind wr_top wr_handshake_checker #(
    .WIDTH($bits(wr_pkg::event_t))
) u_trk_event_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(trk_events.valid),
    .ready(trk_events.ready),
    .data (trk_events.event_word)
);

bind wr_top wr_handshake_checker #(
    .WIDTH($bits(wr_pkg::event_t))
) u_fsync_event_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fsync_events.valid),
    .ready(fsync_events.ready),
    .data (fsync_events.event_word)
);

bind wr_top wr_handshake_checker #(
    .WIDTH($bits(wr_pkg::event_t))
) u_vit_event_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(vit_events.valid),
    .ready(vit_events.ready),
    .data (vit_events.event_word)
);

bind wr_top wr_handshake_checker #(
    .WIDTH($bits(wr_pkg::vit_job_t))
) u_job_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(vit_jobs.job_valid),
    .ready(vit_jobs.job_ready),
    .data (vit_jobs.job)
);

bind wr_top wr_handshake_checker #(
    .WIDTH($bits(wr_pkg::record_req_t))
) u_record_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(records.valid),
    .ready(records.ready),
    .data (records.record)
);

bind wr_top wr_handshake_checker #(
    .WIDTH(wr_pkg::AXIS_W)
) u_axis_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_axis_tvalid),
    .ready(s_axis_tready),
    .data (s_axis_tdata)
);

bind wr_top wr_handshake_checker #(
    .WIDTH(wr_pkg::AXIS_W)
) u_axis_b_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_axis_b_tvalid),
    .ready(s_axis_b_tready),
    .data (s_axis_b_tdata)
);

bind wr_top wr_handshake_checker #(
    .WIDTH($bits(wr_pkg::node_update_t))
) u_node_update_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(node_updates.valid),
    .ready(node_updates.ready),
    .data (node_updates.update)
);

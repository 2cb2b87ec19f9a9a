// Checker binds of wr_fft

bind wr_fft wr_fft_checker u_fft_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .gate_enable               (gate_enable),
    .table_busy                (table_busy),
    .engine_busy               (engine_busy),
    .finish_busy               (finish_busy),
    .req_valid                 (windows.req_valid),
    .req_ready                 (windows.req_ready),
    .req_channel               (windows.req.channel),
    .req_scale_first           (windows.req.scale_first),
    .req_scale_second          (windows.req.scale_second),
    .req_combined              (windows.req.combined),
    .req_lane1_scale_first     (windows.req.lane1_scale_first),
    .req_lane1_scale_second    (windows.req.lane1_scale_second),
    .clear_valid               (windows.clear_valid),
    .clear_channel             (windows.clear_channel),
    .job_valid                 (job_valid),
    .job_channel               (job.channel),
    .job_log2_points           (job.payload.log2_points),
    .job_combined              (job.combine.combined),
    .summary_valid             (summary_valid),
    .summary_ready             (summary_ready),
    .summary_combined          (u_engine.combined),
    .summary_lane1_present     (u_engine.current.combine.lane1_present),
    .summary_lane_weighted     (summary.lane_weighted),
    .detect_valid              (detections.valid),
    .detect_ready              (detections.ready),
    .detect_channel            (detections.result.channel),
    .detect_hit                (detections.result.hit),
    .kept_taken                (u_finish.result_ready && u_finish.kept_here && !u_finish.pass_now),
    .kept_valid                (u_finish.kept_valid),
    .butterfly_valid           (u_engine.g_lane[0].u_lane.u_butterfly.product_valid[1]),
    .butterfly_shift           (u_engine.g_lane[0].u_lane.u_butterfly.shift),
    .butterfly_sum_re          (u_engine.g_lane[0].u_lane.u_butterfly.delayed_re[1]),
    .butterfly_sum_im          (u_engine.g_lane[0].u_lane.u_butterfly.delayed_im[1]),
    .butterfly_rotated_re      (u_engine.g_lane[0].u_lane.u_butterfly.rotated_re),
    .butterfly_rotated_im      (u_engine.g_lane[0].u_lane.u_butterfly.rotated_im),
    .lane1_enable              (u_engine.lane_enable[1]),
    .lane1_butterfly_valid     (u_engine.g_lane[1].u_lane.u_butterfly.product_valid[1]),
    .lane1_butterfly_shift     (u_engine.g_lane[1].u_lane.u_butterfly.shift),
    .lane1_butterfly_sum_re    (u_engine.g_lane[1].u_lane.u_butterfly.delayed_re[1]),
    .lane1_butterfly_sum_im    (u_engine.g_lane[1].u_lane.u_butterfly.delayed_im[1]),
    .lane1_butterfly_rotated_re(u_engine.g_lane[1].u_lane.u_butterfly.rotated_re),
    .lane1_butterfly_rotated_im(u_engine.g_lane[1].u_lane.u_butterfly.rotated_im)
);

bind wr_fft wr_handshake_checker #(
    .WIDTH($bits(wr_pkg::detection_t))
) u_detect_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(detections.valid),
    .ready(detections.ready),
    .data (detections.result)
);

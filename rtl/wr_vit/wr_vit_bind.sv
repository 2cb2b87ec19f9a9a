// Checker bind for wr_vit

bind wr_vit wr_vit_checker #(
    .STATE_W($bits(state))
) u_vit_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .gate_enable    (gate_enable),
    .header_waiting (header_waiting),
    .frame_waiting  (frame_waiting),
    .engine_busy    (engine_busy),
    .state          (state),
    .job_valid      (jobs.job_valid),
    .job_ready      (jobs.job_ready),
    .job_in_is_frame(jobs.job.is_frame),
    .job_in_steps   (jobs.job.steps),
    .job_is_frame   (job.is_frame),
    .rd_en          (jobs.rd_en),
    .rd_word        (jobs.rd_word),
    .acs_underrun   (acs_underrun),
    .release_valid  (jobs.release_valid),
    .free           (payload.free),
    .claim_valid    (payload.claim_valid),
    .claim_buffer   (payload.claim_buffer),
    .beat_valid     (payload.beat_valid),
    .beat_ready     (payload.beat_ready),
    .beat_data      (payload.beat_data),
    .beat_last      (payload.beat_last),
    .beat_buffer    (payload.beat_buffer),
    .event_valid    (events.valid),
    .event_ready    (events.ready),
    .event_word     (events.event_word)
);

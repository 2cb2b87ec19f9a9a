// Checker binds for wr_ctx

bind wr_ctx wr_ctx_checker #(
    .CHANNELS(CHANNELS)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .token_valid    (tokens.valid),
    .token_ready    (tokens.ready),
    .token          (tokens.token),
    .record_valid   (records.valid),
    .record_ready   (records.ready),
    .record         (records.record),
    .detection_valid(detections.valid),
    .detection_ready(detections.ready),
    .event_valid    ({tsrch_events.valid, trk_events.valid, fsync_events.valid, vit_events.valid}),
    .event_ready    ({tsrch_events.ready, trk_events.ready, fsync_events.ready, vit_events.ready}),
    .status_req     (host.status_req),
    .status_valid   (host.status_valid),
    .update_valid   (updates.valid),
    .update_ready   (updates.ready),
    .update         (updates.update),
    .select_kind    (select_kind),
    .s2_valid       (s2_valid),
    .s2_kind        (s2_kind),
    .s2_channel     (s2_channel),
    .token_push     (token_push),
    .token_data     (token_data),
    .record_push    (record_push),
    .record_data    (record_data),
    .held_valid     (held_valid),
    .pass_overrun   (pass_overrun)
);

bind wr_ctx_core wr_ctx_core_checker #(
    .CHANNELS(CHANNELS),
    .ADDR_W  (ADDR_W)
) u_core_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .words         (words),
    .mailbox_valid (mailbox_valid),
    .mailbox_abort (mailbox_abort),
    .mailbox_epoch (mailbox_epoch),
    .channel_ok    (channel_ok),
    .address       (address),
    .word_old      (word_old),
    .absorb        (absorb),
    .adopted       (adopted),
    .commit_valid  (commit_valid),
    .commit_ready  (commit_ready),
    .commit_mask   (commit_mask),
    .record_make   (record_make),
    .record_base   (record_base),
    .s2_event      (s2_event),
    .held_set      (held_set),
    .held_valid    (held_valid),
    .held_record   (held_record),
    .unlock_valid  (unlock_valid),
    .unlock_channel(unlock_channel),
    .late_result   (late_result),
    .cfg_write     (cfg_write),
    .burst_write   (burst_write),
    .cfg_read      (cfg_read),
    .cfg_valid     (cfg_valid)
);

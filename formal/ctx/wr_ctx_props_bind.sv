// Proof properties bound into the control words

bind wr_ctx_core wr_ctx_props #(
    .CHANNELS(CHANNELS),
    .ADDR_W  (ADDR_W)
) u_props (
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
    .commit_mask   (commit_mask),
    .record_make   (record_make),
    .record_base   (record_base),
    .s2_event      (s2_event),
    .held_set      (held_set),
    .held_record   (held_record),
    .cfg_write     (cfg_write),
    .burst_write   (burst_write),
    .shadow_cfg    (shadow_cfg),
    .cfg_valid     (cfg_valid),
    .cfg_memory    (u_cfg_ram.g_flops.mem),
    .status_stage  (u_status.status_stage),
    .status_channel(u_status.status_channel_q),
    .status_valid  (status_valid),
    .status_cfg    (status_cfg),
    .token_push    (token_push),
    .token_data    (token_data)
);

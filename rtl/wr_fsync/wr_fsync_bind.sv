// Checker bind for wr_fsync

bind wr_fsync wr_fsync_checker u_fsync_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .event_push     (event_push),
    .event_room     (event_room),
    .write_push     (write_push),
    .write_room     (write_room),
    .job_push       (job_push),
    .job_room       (job_ready_in),
    .decide_complete(decide_complete),
    .decide_store   (decide_store),
    .corr_count     (corr_count),
    .owner          (owner),
    .corr_channel   (corr_channel),
    .write_blocked  (write_blocked && write_head_valid),
    .job_valid      (jobs.job_valid),
    .job_ready      (jobs.job_ready),
    .job            (jobs.job),
    .rd_en          (jobs.rd_en),
    .rd_word        (jobs.rd_word),
    .rd_valid       (jobs.rd_valid),
    .event_valid    (events.valid),
    .event_ready    (events.ready),
    .event_word     (events.event_word)
);

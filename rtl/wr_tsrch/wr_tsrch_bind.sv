// Timing search checker bind

bind wr_tsrch wr_tsrch_checker u_tsrch_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .tap_accept  (tap_accept),
    .tap_channel (taps.token.channel),
    .s1_valid    (s1_valid),
    .s1_channel  (s1_tag.channel),
    .s2_valid    (s2_valid),
    .s2_channel  (s2_tag.channel),
    .s3_valid    (s3_valid),
    .s3_channel  (s3_tag.channel),
    .s4_valid    (s4_valid),
    .s4_channel  (s4_tag.channel),
    .s5_valid    (s5_valid),
    .s5_channel  (s5_tag.channel),
    .s6_valid    (s6_valid),
    .s6_channel  (s6_channel_id),
    .search_done (search_done),
    .searching   (searching),
    .event_push  (event_push),
    .event_ready (event_ready),
    .events_valid(events.valid),
    .events_ready(events.ready),
    .events_word (events.event_word)
);

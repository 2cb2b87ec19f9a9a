// Channelizer checker binding

bind wr_chan wr_chan_checker #(
    .HISTORY_ADDR_W(HISTORY_ADDR_W)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .samples_valid    (samples.valid),
    .samples_ready    (samples.ready),
    .samples_i        (samples.i),
    .samples_q        (samples.q),
    .samples_frame_end(samples.frame_end),
    .samples_stamp    (samples.stamp),
    .done             (frames.done),
    .bank             (frames.bank),
    .frame            (frames.frame),
    .busy             (busy),
    .pass_start       (pass_start),
    .frame_pending    (frame_pending),
    .pass_reading     (pass_reading),
    .pass_reads       (pass_reads),
    .writes_in_pass   (u_intake.writes_in_pass),
    .write_enable     (write_enable),
    .mac_valid        (mac_valid),
    .butterfly_write  (u_fft.bf_valid[5])
);

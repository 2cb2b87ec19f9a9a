// Announcement schedule properties bound into the channelizer

bind wr_chan wr_chan_due_props #(
    .DUE_W(DUE_W)
) u_due_props (
    .clk              (clk),
    .rst_n            (rst_n),
    .now              (now),
    .due_0            (due[0]),
    .due_1            (due[1]),
    .due_2            (due[2]),
    .due_3            (due[3]),
    .ends_taken       (ends_taken),
    .frame_count      (frame_count[2:0]),
    .busy             (busy),
    .next_lane        (next_lane),
    .pass_frame_a     (pass_frame_a),
    .pass_frame_b     (pass_frame_b),
    .pass_start       (pass_start),
    .intake_busy      (u_intake.busy),
    .intake_step      (u_intake.step),
    .hold_frame_end   (u_intake.hold_frame_end),
    .rotated_valid    (u_intake.rotated_valid),
    .rotated_frame_end(u_intake.rotated_frame_end),
    .frame_pending    (frame_pending),
    .reading          (u_filter.reading),
    .reads            (u_filter.reads),
    .valid            (u_filter.valid),
    .last             (u_filter.last),
    .mac_valid        (mac_valid),
    .mac_last         (mac_last)
);

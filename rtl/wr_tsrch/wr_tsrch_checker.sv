// Timing search assertions

module wr_tsrch_checker
  import wr_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      tap_accept,
    input logic   [   CHANNEL_W-1:0] tap_channel,
    input logic   [             1:0] tap_antenna,
    input logic                      tap_lane1_used,
    input logic                      tap_lane1_valid,
    input logic                      s1_valid,
    input logic   [   CHANNEL_W-1:0] s1_channel,
    input logic                      s2_valid,
    input logic   [   CHANNEL_W-1:0] s2_channel,
    input logic                      s3_valid,
    input logic   [   CHANNEL_W-1:0] s3_channel,
    input logic                      s4_valid,
    input logic   [   CHANNEL_W-1:0] s4_channel,
    input logic                      s5_valid,
    input logic   [   CHANNEL_W-1:0] s5_channel,
    input logic                      s5_completes,
    input logic   [       LANES-1:0] s5_take,
    input logic                      s6_valid,
    input logic   [   CHANNEL_W-1:0] s6_channel,
    input logic                      search_done,
    input logic   [NUM_CHANNELS-1:0] searching,
    input logic                      event_push,
    input logic                      event_ready,
    input logic                      events_valid,
    input logic                      events_ready,
    input event_t                    events_word
);

  // Finish every context update before the channel's next tap sample
  a_update_before_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_accept |-> !(s1_valid && s1_channel == tap_channel) &&
      !(s2_valid && s2_channel == tap_channel) && !(s3_valid && s3_channel == tap_channel) &&
      !(s4_valid && s4_channel == tap_channel) && !(s5_valid && s5_channel == tap_channel) &&
      !(s6_valid && s6_channel == tap_channel))
  else $error("%m: channel %0d sample arrived while its update was in flight", tap_channel);

  // Write back a fixed six cycles after the tap
  a_update_latency :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid |-> ##5 s6_valid)
  else $error("%m: context write-back not six cycles after the tap");

  // Report once per search
  a_done_searching :
  assert property (@(posedge clk) disable iff (!rst_n) search_done |-> searching[s6_channel])
  else $error("%m: event for channel %0d, which is not searching", s6_channel);

  // Never lose an event
  a_event_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) event_push |-> event_ready)
  else $error("%m: event queue full");

  // Report only the search's own events
  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      events_valid |-> events_word.code inside {EV_TIMING_DONE, EV_NO_TIMING})
  else $error("%m: unexpected event code %0d", events_word.code);

  // Use lane 1 only in a combined channel
  a_lane1_combined :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_accept && tap_lane1_used |-> tap_antenna == ANTENNA_COMBINED)
  else $error("%m: channel %0d uses lane 1 in antenna setting %0d", tap_channel, tap_antenna);

  wr_handshake_checker #(
      .WIDTH($bits(event_t))
  ) u_events_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(events_valid),
      .ready(events_ready),
      .data (events_word)
  );

  // Cover points
  c_block_both_lanes :
  cover property (@(posedge clk) disable iff (!rst_n) s5_valid && s5_completes && (s5_take == 2'b11));

  c_lane1_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
      tap_accept && tap_lane1_used && !tap_lane1_valid);

endmodule

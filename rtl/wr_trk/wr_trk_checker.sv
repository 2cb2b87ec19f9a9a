// Tracker assertions

module wr_trk_checker
  import wr_pkg::*;
#(
    parameter int unsigned DEPTH = 11
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    tap_accept,
    input logic    [CHANNEL_W-1:0] tap_channel,
    input logic    [    DEPTH-1:0] stage_valid,
    input logic    [CHANNEL_W-1:0] stage_channel      [DEPTH],
    input logic                    event_push,
    input logic                    event_ready,
    input logic                    events_valid,
    input logic                    events_ready,
    input event_t                  events_word,
    input logic                    symbols_valid,
    input symbol_t                 symbol,
    input logic                    combine_push,
    input logic                    combine_ready,
    input logic                    cover_both_weighted,
    input logic                    cover_switch,
    input logic                    cover_absent,
    input logic                    cover_below_minimum
);

  logic in_flight;

  always_comb begin
    in_flight = 1'b0;
    for (int stage = 0; stage < DEPTH; stage++) begin
      if (stage_valid[stage] && stage_channel[stage] == tap_channel) begin
        in_flight = 1'b1;
      end
    end
  end

  // Finish every context update before the channel's next tap sample
  a_update_before_next :
  assert property (@(posedge clk) disable iff (!rst_n) tap_accept |-> !in_flight)
  else $error("%m: channel %0d sample arrived while its update was in flight", tap_channel);

  // Finish the write-back a fixed eleven cycles after the tap
  a_update_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid[0] |-> ##(DEPTH - 1) stage_valid[DEPTH-1])
  else $error("%m: context write-back not %0d cycles after the tap", DEPTH);

  // Never lose an event
  a_event_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) event_push |-> event_ready)
  else $error("%m: event queue full");

  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      events_valid |-> events_word.code == EV_LOSS_OF_LOCK)
  else $error("%m: unexpected event code %0d", events_word.code);

  // Keep the outputs known
  a_symbol_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(symbols_valid))
  else $error("%m: symbol valid unknown");

  a_symbol_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) symbols_valid |-> !$isunknown(symbol))
  else $error("%m: symbol fields unknown");

  // Never drop a symbol end on its way to the combiner
  a_combine_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) combine_push |-> combine_ready)
  else $error("%m: combiner queue full");

  // Combiner cases
  c_both_weighted :
  cover property (@(posedge clk) disable iff (!rst_n) cover_both_weighted);

  c_reference_switch :
  cover property (@(posedge clk) disable iff (!rst_n) cover_switch);

  c_lane1_absent :
  cover property (@(posedge clk) disable iff (!rst_n) cover_absent);

  c_below_minimum :
  cover property (@(posedge clk) disable iff (!rst_n) cover_below_minimum);

  wr_handshake_checker #(
      .WIDTH($bits(event_t))
  ) u_events_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(events_valid),
      .ready(events_ready),
      .data (events_word)
  );

endmodule

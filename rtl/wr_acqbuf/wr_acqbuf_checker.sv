// Search ring assertions

module wr_acqbuf_checker
  import wr_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    rd_en,
    input logic [ RING_ADDR_W-1:0] rd_word,
    input logic                    rd_valid,
    input logic                    post_window,
    input logic                    request_ready,
    input logic                    accept_sample,
    input logic [NUM_CHANNELS-1:0] pending_valid,
    input logic                    capture_valid,
    input logic [   CHANNEL_W-1:0] capture_channel,
    input logic                    quant_valid,
    input logic                    quant_first,
    input logic [   CHANNEL_W-1:0] quant_channel,
    input logic                    hop_end,
    input logic                    context_write,
    input logic [             2:0] scale,
    input logic [             2:0] scale_next_written,
    input logic                    quant_lane0_b,
    input logic                    scale_b,
    input logic                    clear_valid,
    input logic [             2:0] lane1_scale,
    input logic [             2:0] lane1_scale_next_written,
    input logic                    request_combined,
    input logic                    request_lane1_present
);

  // Answer every ring read exactly RING_READ_LATENCY cycles later
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid == $past(rd_en, RING_READ_LATENCY))
  else $error("%m: ring read answered out of turn");

  // Keep reads inside the ring, because the array has no words past 32 x 768
  a_read_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_word < RING_ADDR_W'(RING_WORDS))
  else $error("%m: ring read of word %0d", rd_word);

  // Never lose a request to a full FIFO
  a_request_kept :
  assert property (@(posedge clk) disable iff (!rst_n) post_window |-> request_ready)
  else $error("%m: window request dropped, request FIFO full");

  // Retire a channel's write before its next sample
  a_write_retired :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_sample |-> !pending_valid[quant_channel])
  else
    $error("%m: channel %0d sample arrived before its last write reached the ring", quant_channel);

  // Never see one channel in two pipeline stages at once
  a_slot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_valid && quant_valid |-> capture_channel != quant_channel)
  else $error("%m: channel %0d tapped twice in two cycles", quant_channel);

  // Change the scale only at a hop end, by one step
  a_scale_at_hop :
  assert property (@(posedge clk) disable iff (!rst_n)
      context_write && !quant_first && (scale_next_written != scale) |->
          hop_end && ((scale_next_written == scale + 3'd1) || (scale_next_written + 3'd1 == scale)))
  else $error("%m: scale moved from %0d to %0d outside a hop end", scale, scale_next_written);

  // Restart the scale only when lane 0 moves to the other antenna
  a_scale_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      context_write && quant_valid && quant_first |->
          scale_next_written == ((quant_lane0_b != scale_b) ? 3'd2 : scale))
  else $error("%m: scale %0d after a restart from %0d", scale_next_written, scale);

  // Clear only after a restart
  a_clear_on_restart :
  assert property (@(posedge clk) disable iff (!rst_n) clear_valid |-> $past(
      quant_valid && quant_first
  ))
  else $error("%m: clear without a restart");

  // Move lane 1's scale by the same rule, and restart it with the ring
  a_lane1_scale_at_hop :
  assert property (@(posedge clk) disable iff (!rst_n)
      context_write && !quant_first && (lane1_scale_next_written != lane1_scale) |->
          hop_end && ((lane1_scale_next_written == lane1_scale + 3'd1)
                      || (lane1_scale_next_written + 3'd1 == lane1_scale)))
  else
    $error(
        "%m: lane 1 scale moved from %0d to %0d outside a hop end",
        lane1_scale,
        lane1_scale_next_written
    );

  a_lane1_scale_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      context_write && quant_valid && quant_first |-> lane1_scale_next_written == 3'd2)
  else $error("%m: lane 1 scale %0d after a restart", lane1_scale_next_written);

  // Cover points
  c_combined_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      post_window && request_combined && request_lane1_present);

  c_combined_window_without_b :
  cover property (@(posedge clk) disable iff (!rst_n)
      post_window && request_combined && !request_lane1_present);

endmodule

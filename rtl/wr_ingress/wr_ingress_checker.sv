// Ingress assertions

module wr_ingress_checker
  import wr_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH   = 8,
    parameter int unsigned FIFO_COUNT_W = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_axis_tready,
    input logic                    samples_valid,
    input logic                    samples_ready,
    input logic [    SAMPLE_W-1:0] samples_i,
    input logic [    SAMPLE_W-1:0] samples_q,
    input logic                    samples_frame_end,
    input logic [     STAMP_W-1:0] samples_stamp,
    input logic                    gained_valid,
    input logic [FIFO_COUNT_W-1:0] fifo_count,
    input logic                    overflow_event,
    input logic                    level_update,
    input logic                    agc_freeze,
    input logic [            15:0] gain_level,
    input logic [            31:0] power_level
);

  // Stream ready exactly when out of reset
  a_ready_out_of_reset :
  assert property (@(posedge clk) s_axis_tready == rst_n);

  // Queue output held until taken
  a_samples_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    samples_valid && !samples_ready |=> samples_valid
        && $stable(
      {samples_i, samples_q, samples_frame_end, samples_stamp}
  ));

  // Drop only at a full queue, one pulse per sample
  a_overflow_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && overflow_event |-> $past(
      gained_valid
  ) && $past(
      fifo_count
  ) == FIFO_COUNT_W'(FIFO_DEPTH));

  a_no_silent_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    gained_valid && fifo_count == FIFO_COUNT_W'(FIFO_DEPTH) |=> overflow_event);

  // Power and gain move only after a block, the gain by one step and not while frozen
  a_power_per_block :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && power_level != $past(
      power_level
  ) |-> level_update);

  a_gain_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && gain_level != $past(
      gain_level
  ) |-> $past(
      level_update
  ) && !$past(
      agc_freeze
  ) && (gain_level == $past(
      gain_level
  ) + 16'd1 || gain_level == $past(
      gain_level
  ) - 16'd1));

endmodule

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
    input logic [            15:0] gain_target,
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

  // Power and gain move only after a block and not while frozen, the gain up by one step or down
  // by one to sixteen
  localparam logic [15:0] ATTACK_MAX = 16'd16;

  a_power_per_block :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && power_level != $past(
      power_level
  ) |-> level_update);

  a_gain_step_size :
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
  ) + 16'd1 || (gain_level < $past(
      gain_level
  ) && $past(
      gain_level
  ) - gain_level <= ATTACK_MAX)));

  // Count the blocks of the AGC's window independently of the unit
  localparam int unsigned WINDOW_BLOCKS = 16;
  localparam int unsigned WINDOW_COUNT_W = $clog2(WINDOW_BLOCKS);
  localparam logic [WINDOW_COUNT_W-1:0] WINDOW_LAST = WINDOW_COUNT_W'(WINDOW_BLOCKS - 1);
  localparam int unsigned PRODUCT_W = 64;

  logic [15:0] target_used;
  logic [PRODUCT_W-1:0] fast_high;
  logic [PRODUCT_W-1:0] fast_low;
  logic inside_fast;
  logic [WINDOW_COUNT_W-1:0] window_blocks;
  logic window_end;

  // Follow the unit's thresholds, which take the target one cycle late
  always_ff @(posedge clk) begin
    target_used <= gain_target;
  end

  assign fast_high   = PRODUCT_W'(target_used) * PRODUCT_W'(82432);
  assign fast_low    = PRODUCT_W'(target_used) * PRODUCT_W'(52224);
  assign inside_fast = PRODUCT_W'(power_level) <= fast_high && PRODUCT_W'(power_level) >= fast_low;
  assign window_end  = (window_blocks == WINDOW_LAST);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_blocks <= '0;
    end else if (level_update) begin
      if (agc_freeze || !inside_fast || window_end) begin
        window_blocks <= '0;
      end else begin
        window_blocks <= window_blocks + 1'b1;
      end
    end
  end

  // A step of more than one comes only from a block above the fast band
  a_attack_above_fast_band :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && gain_level + 16'd1 < $past(
      gain_level
  ) |-> $past(
      PRODUCT_W'(power_level) > fast_high
  ));

  // Inside the fast band the gain steps only at the end of a window
  a_slow_step_at_window_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    level_update && inside_fast && !window_end |=> $stable(
      gain_level
  ));

endmodule

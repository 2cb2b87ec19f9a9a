// AGC gain at the tracking tap

module wr_ddc_gain
  import wr_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Gain of every channelizer frame
    input logic               frame_done,
    input logic [FRAME_W-1:0] frame,
    input logic [ GAIN_W-1:0] frame_gain,

    // Slot to answer
    input  logic  [FRAME_W-1:0] tap_frame,
    input  rate_t               tap_rate,
    output logic  [ GAIN_W-1:0] tap_gain
);

  // Changes older than the longest chain delay are folded into the base
  localparam logic signed [FRAME_W-1:0] RETIRE_FRAMES = FRAME_W'(512);

  // Chain delay from the ingress gain to the centre of a tracking tap sample, in frames
  function automatic logic signed [FRAME_W-1:0] chain_frames(input rate_t rate);
    case (rate)
      3'd0: chain_frames = FRAME_W'(497);
      3'd1: chain_frames = FRAME_W'(305);
      3'd2: chain_frames = FRAME_W'(209);
      3'd3: chain_frames = FRAME_W'(161);
      3'd4: chain_frames = FRAME_W'(41);
      default: chain_frames = FRAME_W'(21);
    endcase
  endfunction

  logic        [ GAIN_W-1:0] newest_gain;
  logic        [ GAIN_W-1:0] base_gain;
  logic        [  DEPTH-1:0] change_valid;
  logic        [FRAME_W-1:0] change_frame      [DEPTH];
  logic        [ GAIN_W-1:0] change_gain       [DEPTH];

  logic        [ GAIN_W-1:0] next_base_gain;
  logic        [  DEPTH-1:0] next_change_valid;
  logic        [FRAME_W-1:0] next_change_frame [DEPTH];
  logic        [ GAIN_W-1:0] next_change_gain  [DEPTH];
  logic signed [FRAME_W-1:0] change_age        [DEPTH];
  logic signed [FRAME_W-1:0] tap_age           [DEPTH];
  logic signed [FRAME_W-1:0] tap_delay;

  // Push a change and retire the old ones
  always_comb begin
    next_base_gain    = base_gain;
    next_change_valid = change_valid;
    next_change_frame = change_frame;
    next_change_gain  = change_gain;
    if (frame_done && frame_gain != newest_gain) begin
      if (change_valid[DEPTH-1]) begin
        next_base_gain = change_gain[DEPTH-1];
      end
      for (int index = DEPTH - 1; index > 0; index--) begin
        next_change_valid[index] = change_valid[index-1];
        next_change_frame[index] = change_frame[index-1];
        next_change_gain[index]  = change_gain[index-1];
      end
      next_change_valid[0] = 1'b1;
      next_change_frame[0] = frame;
      next_change_gain[0]  = frame_gain;
    end
    for (int index = DEPTH - 1; index >= 0; index--) begin
      change_age[index] = $signed(frame - next_change_frame[index]);
      if (frame_done && next_change_valid[index] && change_age[index] >= RETIRE_FRAMES) begin
        next_change_valid[index] = 1'b0;
        next_base_gain           = next_change_gain[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      newest_gain  <= GAIN_RESET;
      base_gain    <= GAIN_RESET;
      change_valid <= '0;
    end else begin
      if (frame_done) begin
        newest_gain <= frame_gain;
      end
      base_gain    <= next_base_gain;
      change_valid <= next_change_valid;
    end
  end

  always_ff @(posedge clk) begin
    change_frame <= next_change_frame;
    change_gain  <= next_change_gain;
  end

  // Take the newest change that has reached the tap
  assign tap_delay = chain_frames(tap_rate);

  always_comb begin
    tap_gain = base_gain;
    for (int index = DEPTH - 1; index >= 0; index--) begin
      tap_age[index] = $signed(tap_frame - change_frame[index]);
      if (change_valid[index] && tap_age[index] >= tap_delay) begin
        tap_gain = change_gain[index];
      end
    end
  end

endmodule

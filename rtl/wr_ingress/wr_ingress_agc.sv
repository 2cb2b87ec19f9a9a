// Digital gain, power meter and AGC

module wr_ingress_agc
  import wr_pkg::*;
  import wr_ingress_gain_pkg::*;
#(
    parameter int unsigned LEVEL_W = 18
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       level_valid,
    input  logic                       level_frame_end,
    input  logic signed [ LEVEL_W-1:0] level_i,
    input  logic signed [ LEVEL_W-1:0] level_q,
    input  logic        [        15:0] gain_target,
    input  logic                       agc_freeze,
    input  logic        [         3:0] power_log2,
    output logic                       out_valid,
    output logic                       out_frame_end,
    output logic signed [SAMPLE_W-1:0] out_i,
    output logic signed [SAMPLE_W-1:0] out_q,
    output logic        [  GAIN_W-1:0] out_gain,
    output logic        [        31:0] power_level,
    output logic        [        15:0] gain_level
);

  // Gain steps of 0.5 dB
  localparam int unsigned GAIN_STEP_W = GAIN_W;
  localparam logic [GAIN_STEP_W-1:0] GAIN_STEP_RESET = GAIN_RESET;
  localparam logic [GAIN_STEP_W-1:0] GAIN_STEP_MAX = 7'd127;
  localparam int unsigned MANTISSA_W = 16;
  localparam int unsigned SHIFT_W = 4;

  // Level has four fraction bits and the mantissa fifteen
  localparam int unsigned PRODUCT_W = LEVEL_W + MANTISSA_W + 1;
  localparam int unsigned SHIFT_BASE = 19;
  localparam int unsigned SCALED_W = 26;
  localparam int unsigned SQUARE_W = 2 * SAMPLE_W;
  localparam int unsigned ENERGY_W = SQUARE_W + 1;
  localparam int unsigned SUM_W = ENERGY_W + 15;
  localparam int unsigned BLOCK_COUNT_W = 15;
  localparam int unsigned THRESHOLD_W = 34;

  // Power blocks averaged for a step inside the fast band
  localparam int unsigned WINDOW_BLOCKS = 16;
  localparam int unsigned WINDOW_LOG2 = $clog2(WINDOW_BLOCKS);
  localparam int unsigned FILL_W = $clog2(WINDOW_BLOCKS + 1);
  localparam int unsigned POWER_W = 32;
  localparam int unsigned WINDOW_SUM_W = THRESHOLD_W + WINDOW_LOG2;

  // Attack of 2 to 16 steps above the fast band, against POWER / 512
  localparam int unsigned ATTACK_MIN = 2;
  localparam int unsigned ATTACK_MAX = 16;
  localparam int unsigned ATTACK_W = $clog2(ATTACK_MAX + 1);
  localparam int unsigned ATTACK_SHIFT = 9;
  localparam int unsigned ATTACK_LEVEL_W = 26;

  localparam logic signed [SCALED_W-1:0] SAMPLE_MAX = SCALED_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] SAMPLE_MIN = -SCALED_W'(1 << (SAMPLE_W - 1));

  logic [GAIN_STEP_W-1:0] gain_step;
  logic [MANTISSA_W-1:0] mantissa;
  logic [SHIFT_W-1:0] shift;
  logic [GAIN_STEP_W-1:0] mantissa_step;

  logic [3:1] gain_valid;
  logic [3:1] gain_frame_end;
  logic [SHIFT_W-1:0] shift_stage2;
  logic [SHIFT_W-1:0] shift_stage3;
  logic [GAIN_STEP_W-1:0] step_stage2;
  logic [GAIN_STEP_W-1:0] step_stage3;
  logic [GAIN_STEP_W-1:0] step_scaled;
  logic signed [PRODUCT_W-1:0] product_i;
  logic signed [PRODUCT_W-1:0] product_q;
  logic [SHIFT_W:0] round_shift;
  logic signed [PRODUCT_W-1:0] round_half;
  logic signed [SCALED_W-1:0] scaled_i;
  logic signed [SCALED_W-1:0] scaled_q;

  logic [2:1] power_valid;
  logic signed [SQUARE_W-1:0] square_i;
  logic signed [SQUARE_W-1:0] square_q;
  logic [ENERGY_W-1:0] energy;
  logic [SUM_W-1:0] sum;
  logic [SUM_W-1:0] block_sum;
  logic [BLOCK_COUNT_W-1:0] block_count;
  logic [BLOCK_COUNT_W-1:0] block_mask;
  logic block_end;
  logic block_done;
  logic [3:0] block_log2;
  logic level_update;

  logic [THRESHOLD_W-1:0] target_scaled;
  logic [THRESHOLD_W-1:0] target_high;
  logic [THRESHOLD_W-1:0] target_low;
  logic [THRESHOLD_W-1:0] target_fast_high;
  logic [THRESHOLD_W-1:0] target_fast_low;
  logic far_above;
  logic far_below;
  logic window_full;
  logic window_above;
  logic window_below;
  logic window_clear;
  logic [POWER_W-1:0] block_power;
  logic [WINDOW_SUM_W-1:0] window_base;
  logic [FILL_W-1:0] window_fill_base;
  logic [WINDOW_SUM_W-1:0] window_sum;
  logic [FILL_W-1:0] window_fill;
  logic [ATTACK_LEVEL_W-1:0] attack_threshold[ATTACK_MIN+1:ATTACK_MAX];
  logic [ATTACK_LEVEL_W-1:0] attack_level;
  logic [ATTACK_W-1:0] attack_next;
  logic [ATTACK_W-1:0] attack_steps;

  // Gain multiply
  wr_mult #(
      .A_W(LEVEL_W),
      .B_W(MANTISSA_W + 1)
  ) u_gain_i (
      .clk    (clk),
      .a      (level_i),
      .b      ($signed({1'b0, mantissa})),
      .product(product_i)
  );

  wr_mult #(
      .A_W(LEVEL_W),
      .B_W(MANTISSA_W + 1)
  ) u_gain_q (
      .clk    (clk),
      .a      (level_q),
      .b      ($signed({1'b0, mantissa})),
      .product(product_q)
  );

  // Track samples through the multiply
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_valid     <= '0;
      gain_frame_end <= '0;
      out_valid      <= 1'b0;
      out_frame_end  <= 1'b0;
    end else begin
      gain_valid     <= {gain_valid[2:1], level_valid};
      gain_frame_end <= {gain_frame_end[2:1], level_frame_end};
      out_valid      <= gain_valid[3];
      out_frame_end  <= gain_frame_end[3];
    end
  end

  // Keep the shift that matches the mantissa in the multiply
  always_ff @(posedge clk) begin
    shift_stage2 <= shift;
    shift_stage3 <= shift_stage2;
  end

  // Carry the step in force with the sample
  always_ff @(posedge clk) begin
    step_stage2 <= mantissa_step;
    step_stage3 <= step_stage2;
    step_scaled <= step_stage3;
    out_gain    <= step_scaled;
  end

  // Round and shift the product down to the sample scale
  assign round_shift = (SHIFT_W + 1)'(SHIFT_BASE) - (SHIFT_W + 1)'(shift_stage3);
  assign round_half  = PRODUCT_W'(1) <<< (round_shift - 1'b1);

  always_ff @(posedge clk) begin
    scaled_i <= SCALED_W'((product_i + round_half) >>> round_shift);
    scaled_q <= SCALED_W'((product_q + round_half) >>> round_shift);
  end

  // Saturate to the sample width
  always_ff @(posedge clk) begin
    if (scaled_i > SAMPLE_MAX) begin
      out_i <= SAMPLE_W'(SAMPLE_MAX);
    end else if (scaled_i < SAMPLE_MIN) begin
      out_i <= SAMPLE_W'(SAMPLE_MIN);
    end else begin
      out_i <= SAMPLE_W'(scaled_i);
    end
    if (scaled_q > SAMPLE_MAX) begin
      out_q <= SAMPLE_W'(SAMPLE_MAX);
    end else if (scaled_q < SAMPLE_MIN) begin
      out_q <= SAMPLE_W'(SAMPLE_MIN);
    end else begin
      out_q <= SAMPLE_W'(scaled_q);
    end
  end

  // Square the output for the power meter
  wr_mult #(
      .A_W(SAMPLE_W),
      .B_W(SAMPLE_W)
  ) u_square_i (
      .clk    (clk),
      .a      (out_i),
      .b      (out_i),
      .product(square_i)
  );

  wr_mult #(
      .A_W(SAMPLE_W),
      .B_W(SAMPLE_W)
  ) u_square_q (
      .clk    (clk),
      .a      (out_q),
      .b      (out_q),
      .product(square_q)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_valid <= '0;
    end else begin
      power_valid <= {power_valid[1], out_valid};
    end
  end

  // Sum the energy over a block of 2^power_log2 samples
  assign energy     = ENERGY_W'($unsigned(square_i)) + ENERGY_W'($unsigned(square_q));
  assign block_mask = BLOCK_COUNT_W'((32'd1 << power_log2) - 32'd1);
  assign block_end  = ((block_count & block_mask) == block_mask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum         <= '0;
      block_sum   <= '0;
      block_count <= '0;
      block_done  <= 1'b0;
      block_log2  <= '0;
    end else begin
      block_done <= 1'b0;
      if (power_valid[2]) begin
        if (block_end) begin
          sum         <= '0;
          block_sum   <= sum + SUM_W'(energy);
          block_count <= '0;
          block_done  <= 1'b1;
          block_log2  <= power_log2;
        end else begin
          sum         <= sum + SUM_W'(energy);
          block_count <= block_count + 1'b1;
        end
      end
    end
  end

  // Publish the block mean
  assign block_power = POWER_W'(block_sum >> block_log2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_level  <= '0;
      level_update <= 1'b0;
    end else begin
      level_update <= block_done;
      if (block_done) begin
        power_level <= block_power;
      end
    end
  end

  // Sum the block means since the last window end, step or frozen block. A clear in the same cycle
  // as a block end belongs to the block before, so the new block opens the next window.
  assign window_base      = window_clear ? '0 : window_sum;
  assign window_fill_base = window_clear ? '0 : window_fill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_sum  <= '0;
      window_fill <= '0;
    end else if (block_done) begin
      window_sum  <= window_base + WINDOW_SUM_W'(block_power);
      window_fill <= window_fill_base + 1'b1;
    end else if (window_clear) begin
      window_sum  <= '0;
      window_fill <= '0;
    end
  end

  // Place the dead band at about +/-0.37 dB and the fast band at about +/-1 dB around the target
  assign target_scaled = THRESHOLD_W'(gain_target) << 16;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_high      <= '0;
      target_low       <= '0;
      target_fast_high <= '0;
      target_fast_low  <= '0;
    end else begin
      target_high <= target_scaled + (target_scaled >> 4) + (target_scaled >> 5)
          - (target_scaled >> 8);
      target_low <= target_scaled - (target_scaled >> 4) - (target_scaled >> 6)
          - (target_scaled >> 8);
      target_fast_high <= target_scaled + (target_scaled >> 2) + (target_scaled >> 7);
      target_fast_low <= target_scaled - (target_scaled >> 3) - (target_scaled >> 4)
          - (target_scaled >> 6);
    end
  end

  // Place the attack thresholds at k / 2 dB above the target for k = 3 to 16
  for (genvar steps = ATTACK_MIN + 1; steps <= ATTACK_MAX; steps++) begin : g_attack
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        attack_threshold[steps] <= '0;
      end else begin
        attack_threshold[steps] <= ATTACK_LEVEL_W'(gain_target) *
            ATTACK_LEVEL_W'(attack_ratio(ATTACK_W'(steps)));
      end
    end
  end

  // Count the whole steps of the excess while the block mean is published. The thresholds rise
  // with k, so the highest one passed gives the count.
  assign attack_level = ATTACK_LEVEL_W'(block_power >> ATTACK_SHIFT);

  always_comb begin
    attack_next = ATTACK_W'(ATTACK_MIN);
    for (int steps = ATTACK_MIN + 1; steps <= ATTACK_MAX; steps++) begin
      if (attack_level >= attack_threshold[steps]) begin
        attack_next = ATTACK_W'(steps);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      attack_steps <= ATTACK_W'(ATTACK_MIN);
    end else if (block_done) begin
      attack_steps <= attack_next;
    end
  end

  // One block beyond the fast band steps at once, which keeps the pull-in after reset or a target
  // change fast. Inside it a single block near the dead band's edge is mostly the meter's own
  // noise, so the mean of a whole window decides, and a window closes whether it steps or not.
  assign far_above = THRESHOLD_W'(power_level) > target_fast_high;
  assign far_below = THRESHOLD_W'(power_level) < target_fast_low;
  assign window_full = (window_fill == FILL_W'(WINDOW_BLOCKS));
  assign window_above = window_full && (window_sum > (WINDOW_SUM_W'(target_high) << WINDOW_LOG2));
  assign window_below = window_full && (window_sum < (WINDOW_SUM_W'(target_low) << WINDOW_LOG2));
  assign window_clear = level_update && (agc_freeze || far_above || far_below || window_full);

  // Step the gain once per block at most, above the fast band by the whole excess
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_step <= GAIN_STEP_RESET;
    end else if (level_update && !agc_freeze) begin
      if (far_above) begin
        if (gain_step > GAIN_STEP_W'(attack_steps)) begin
          gain_step <= gain_step - GAIN_STEP_W'(attack_steps);
        end else begin
          gain_step <= '0;
        end
      end else if (window_above && !far_below) begin
        if (gain_step != '0) begin
          gain_step <= gain_step - 1'b1;
        end
      end else if (far_below || window_below) begin
        if (gain_step != GAIN_STEP_MAX) begin
          gain_step <= gain_step + 1'b1;
        end
      end
    end
  end

  // Look up the gain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mantissa      <= gain_mantissa(GAIN_STEP_RESET);
      shift         <= gain_shift(GAIN_STEP_RESET);
      mantissa_step <= GAIN_STEP_RESET;
    end else begin
      mantissa      <= gain_mantissa(gain_step);
      shift         <= gain_shift(gain_step);
      mantissa_step <= gain_step;
    end
  end

  assign gain_level = 16'(gain_step);

endmodule

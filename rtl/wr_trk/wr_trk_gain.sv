// Raw sums brought to a new AGC gain

module wr_trk_gain
  import wr_pkg::*;
  import wr_trk_pkg::*;
(
    input  logic                       clk,
    input  logic        [  GAIN_W-1:0] s4_sample_gain,
    input  logic        [  GAIN_W-1:0] s4_context_gain,
    input  logic signed [PROMPT_W-1:0] s5_prompt_i,
    input  logic signed [PROMPT_W-1:0] s5_prompt_q,
    input  logic        [   AMP_W-1:0] s5_amp,
    output logic signed [PROMPT_W-1:0] s7_prompt_i,
    output logic signed [PROMPT_W-1:0] s7_prompt_q,
    output logic        [   AMP_W-1:0] s7_amp,
    output logic        [  GAIN_W-1:0] s7_gain
);

  // Ratios cover changes of up to 8 dB. A larger change moves the gain by 8 dB and leaves the
  // rest to the following samples, so the sums never lose part of a step.
  localparam int unsigned DELTA_W = GAIN_W + 1;
  localparam int unsigned STEP_MAX = 16;
  localparam int unsigned FRACTION = 14;
  localparam int unsigned RATIO_W = 17;
  localparam int unsigned PROMPT_PRODUCT_W = PROMPT_W + RATIO_W;
  localparam int unsigned AMP_PRODUCT_W = AMP_W + 1 + RATIO_W;

  // The prompt saturates one bit short of its width, so the samples still to come cannot carry it
  // over
  localparam int PROMPT_MAX = (1 << (PROMPT_W - 2)) - 1;

  logic signed [         DELTA_W-1:0] delta;
  logic        [                 5:0] ratio_index;
  logic        [                15:0] ratio;
  logic        [                15:0] s5_ratio;
  logic        [          GAIN_W-1:0] applied_gain;
  logic        [          GAIN_W-1:0] s5_gain;
  logic        [          GAIN_W-1:0] s6_gain;
  logic signed [PROMPT_PRODUCT_W-1:0] product_i;
  logic signed [PROMPT_PRODUCT_W-1:0] product_q;
  logic signed [   AMP_PRODUCT_W-1:0] product_amp;
  logic signed [PROMPT_PRODUCT_W-1:0] shifted_i;
  logic signed [PROMPT_PRODUCT_W-1:0] shifted_q;
  logic signed [   AMP_PRODUCT_W-1:0] shifted_amp;

  // Look up the ratio of the change a stage ahead of the multiply
  assign delta = $signed({1'b0, s4_sample_gain}) - $signed({1'b0, s4_context_gain});

  always_comb begin
    if (delta > $signed(DELTA_W'(STEP_MAX))) begin
      ratio_index = 6'(2 * STEP_MAX);
    end else if (delta < -$signed(DELTA_W'(STEP_MAX))) begin
      ratio_index = '0;
    end else begin
      ratio_index = 6'(delta + $signed(DELTA_W'(STEP_MAX)));
    end
  end

  wr_trk_gain_rom u_rom (
      .index(ratio_index),
      .value(ratio)
  );

  // Take the gain that the ratio reaches
  assign applied_gain = GAIN_W'(s4_context_gain + GAIN_W'(ratio_index) - GAIN_W'(STEP_MAX));

  always_ff @(posedge clk) begin
    s5_ratio <= ratio;
    s5_gain  <= applied_gain;
    s6_gain  <= s5_gain;
    s7_gain  <= s6_gain;
  end

  // Multiply, two stages each
  wr_mult #(
      .A_W(RATIO_W),
      .B_W(PROMPT_W)
  ) u_mult_i (
      .clk    (clk),
      .a      ($signed({1'b0, s5_ratio})),
      .b      (s5_prompt_i),
      .product(product_i)
  );

  wr_mult #(
      .A_W(RATIO_W),
      .B_W(PROMPT_W)
  ) u_mult_q (
      .clk    (clk),
      .a      ($signed({1'b0, s5_ratio})),
      .b      (s5_prompt_q),
      .product(product_q)
  );

  wr_mult #(
      .A_W(RATIO_W),
      .B_W(AMP_W + 1)
  ) u_mult_amp (
      .clk    (clk),
      .a      ($signed({1'b0, s5_ratio})),
      .b      ($signed({1'b0, s5_amp})),
      .product(product_amp)
  );

  // Shift down and saturate
  assign shifted_i   = product_i >>> FRACTION;
  assign shifted_q   = product_q >>> FRACTION;
  assign shifted_amp = product_amp >>> FRACTION;

  always_comb begin
    if (shifted_i > PROMPT_PRODUCT_W'(PROMPT_MAX)) begin
      s7_prompt_i = PROMPT_W'(PROMPT_MAX);
    end else if (shifted_i < -PROMPT_PRODUCT_W'(PROMPT_MAX + 1)) begin
      s7_prompt_i = PROMPT_W'(-(PROMPT_MAX + 1));
    end else begin
      s7_prompt_i = PROMPT_W'(shifted_i);
    end
    if (shifted_q > PROMPT_PRODUCT_W'(PROMPT_MAX)) begin
      s7_prompt_q = PROMPT_W'(PROMPT_MAX);
    end else if (shifted_q < -PROMPT_PRODUCT_W'(PROMPT_MAX + 1)) begin
      s7_prompt_q = PROMPT_W'(-(PROMPT_MAX + 1));
    end else begin
      s7_prompt_q = PROMPT_W'(shifted_q);
    end
    if (shifted_amp > AMP_PRODUCT_W'((1 << AMP_W) - 1)) begin
      s7_amp = AMP_W'((1 << AMP_W) - 1);
    end else begin
      s7_amp = AMP_W'(shifted_amp);
    end
  end

endmodule

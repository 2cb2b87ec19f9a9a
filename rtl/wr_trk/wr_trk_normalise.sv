// Tracker gain steps and normalisation

module wr_trk_normalise
  import wr_pkg::*;
  import wr_trk_pkg::*;
(
    input  logic                         clk,
    input  logic        [    GAIN_W-1:0] s4_sample_gain,
    input  logic        [    GAIN_W-1:0] s4_context_gain,
    input  logic signed [  PROMPT_W-1:0] s5_prompt_i,
    input  logic signed [  PROMPT_W-1:0] s5_prompt_q,
    input  logic        [     AMP_W-1:0] s5_amp,
    input  logic        [     AMP_W-1:0] s5_amp_use,
    input  logic signed [COMBINED_W-1:0] s6_value_i,
    input  logic signed [COMBINED_W-1:0] s6_value_q,
    input  logic signed [COMBINED_W-1:0] s6_value_boundary,
    input  logic        [  OFFSET_W-1:0] s6_value_offset,
    input  logic        [    GAIN_W-1:0] s7_sample_gain,
    input  logic                         s7_combined,
    input  symbol_ctx_t                  s7_ctx,
    output symbol_ctx_t                  s7_ctx_gained,
    output logic signed [    NORM_W-1:0] s8_norm_i,
    output logic signed [    NORM_W-1:0] s8_norm_q,
    output logic signed [    NORM_W-1:0] s8_norm_boundary
);

  logic signed [ PROMPT_W-1:0] s7_gained_prompt_i;
  logic signed [ PROMPT_W-1:0] s7_gained_prompt_q;
  logic        [    AMP_W-1:0] s7_gained_amp;
  logic        [   GAIN_W-1:0] s7_gained_gain;
  logic        [         15:0] amp_mantissa;
  logic        [AMP_EXP_W-1:0] amp_exponent;

  // Stages 4 to 7: bring the prompt and the amplitude to a new AGC gain
  wr_trk_gain u_gain (
      .clk            (clk),
      .s4_sample_gain (s4_sample_gain),
      .s4_context_gain(s4_context_gain),
      .s5_prompt_i    (s5_prompt_i),
      .s5_prompt_q    (s5_prompt_q),
      .s5_amp         (s5_amp),
      .s7_prompt_i    (s7_gained_prompt_i),
      .s7_prompt_q    (s7_gained_prompt_q),
      .s7_amp         (s7_gained_amp),
      .s7_gain        (s7_gained_gain)
  );

  // A symbol's last sample leaves the change to the next sample, so the amplitude update at
  // stage 9 never meets a rescale
  always_comb begin
    s7_ctx_gained = s7_ctx;
    if (s7_sample_gain != s7_ctx.gain && s7_ctx.count != '0) begin
      s7_ctx_gained.prompt_i = s7_gained_prompt_i;
      s7_ctx_gained.prompt_q = s7_gained_prompt_q;
      // An amplitude of the weighted sum counts in units of S, which no gain moves
      if (!(s7_combined && s7_ctx.amp_combined)) begin
        s7_ctx_gained.amp = s7_gained_amp;
      end
      s7_ctx_gained.gain = s7_gained_gain;
    end
  end

  // Stage 5: reciprocal of the amplitude
  wr_trk_recip #(
      .VALUE_W   (AMP_W),
      .EXPONENT_W(AMP_EXP_W)
  ) u_amp_recip (
      .clk     (clk),
      .value   (s5_amp_use),
      .mantissa(amp_mantissa),
      .exponent(amp_exponent)
  );

  // Stages 6 to 8: normalise the prompt and the boundary sum
  wr_trk_scale #(
      .VALUE_W   (COMBINED_W),
      .EXPONENT_W(AMP_EXP_W),
      .SHIFT     (15 - NORM_BITS),
      .OUT_W     (NORM_W)
  ) u_scale_i (
      .clk     (clk),
      .value   (s6_value_i),
      .mantissa(amp_mantissa),
      .exponent(amp_exponent),
      .offset  (s6_value_offset),
      .scaled  (s8_norm_i)
  );

  wr_trk_scale #(
      .VALUE_W   (COMBINED_W),
      .EXPONENT_W(AMP_EXP_W),
      .SHIFT     (15 - NORM_BITS),
      .OUT_W     (NORM_W)
  ) u_scale_q (
      .clk     (clk),
      .value   (s6_value_q),
      .mantissa(amp_mantissa),
      .exponent(amp_exponent),
      .offset  (s6_value_offset),
      .scaled  (s8_norm_q)
  );

  wr_trk_scale #(
      .VALUE_W   (COMBINED_W),
      .EXPONENT_W(AMP_EXP_W),
      .SHIFT     (15 - NORM_BITS),
      .OUT_W     (NORM_W)
  ) u_scale_boundary (
      .clk     (clk),
      .value   (s6_value_boundary),
      .mantissa(amp_mantissa),
      .exponent(amp_exponent),
      .offset  (s6_value_offset),
      .scaled  (s8_norm_boundary)
  );

endmodule

// Tracker symbol step

module wr_trk_loop
  import wr_pkg::*;
  import wr_trk_pkg::*;
(
    input  logic                          tracking,
    input  logic        [LOOP_GAIN_W-1:0] loop_kp,
    input  logic        [LOOP_GAIN_W-1:0] loop_ki,
    input  logic        [            3:0] timing_gain,
    input  late_work_t                    s9_work,
    input  symbol_ctx_t                   s9_ctx,
    input  oscillator_t                   s9_oscillator,
    input  logic signed [     NORM_W-1:0] s9_norm_i,
    input  logic signed [     NORM_W-1:0] s9_norm_q,
    input  logic signed [     NORM_W-1:0] s9_norm_boundary,
    output oscillator_t                   s9_oscillator_next,
    output symbol_ctx_t                   s9_ctx_next,
    output logic        [     SOFT_W-1:0] s9_soft
);

  logic                           s9_negative;
  logic signed [     ERROR_W-1:0] carrier_error;
  logic signed [     ERROR_W-1:0] timing_error;
  logic signed [     ERROR_W-1:0] timing_step;
  logic        [       NCO_W-1:0] phase_step;
  logic signed [         NCO_W:0] freq_sum;
  logic signed [TIMING_ACC_W-1:0] timing_sum;
  logic signed [TIMING_ACC_W-1:0] timing_threshold;
  logic signed [      NORM_W-1:0] soft_full;

  localparam logic signed [ERROR_W-1:0] DEAD_BAND = ERROR_W'(TIMING_DEAD_BAND);

  // Form the phase and timing errors
  assign s9_negative   = s9_work.negative;
  assign carrier_error = s9_negative ? -ERROR_W'(s9_norm_q) : ERROR_W'(s9_norm_q);
  assign timing_error  = s9_ctx.decision ? -ERROR_W'(s9_norm_boundary) : ERROR_W'(s9_norm_boundary);

  // Take a dead band off the timing error, so the loop holds a boundary between two samples
  always_comb begin
    if (timing_error > DEAD_BAND) begin
      timing_step = timing_error - DEAD_BAND;
    end else if (timing_error < -DEAD_BAND) begin
      timing_step = timing_error + DEAD_BAND;
    end else begin
      timing_step = '0;
    end
  end

  assign phase_step = NCO_W'((37'(carrier_error) <<< 24) >>> loop_kp);
  assign freq_sum = (NCO_W + 1)'(s9_oscillator.freq) +
      (NCO_W + 1)'((33'(carrier_error) <<< 20) >>> loop_ki);
  // Leak the accumulator by 2^-timing_gain, so only a steady step above 16 reaches the threshold
  assign timing_sum = s9_ctx.timing_acc + TIMING_ACC_W'(timing_step) -
      (s9_ctx.timing_acc >>> timing_gain);
  assign timing_threshold = TIMING_ACC_W'(1) << (5'(timing_gain) + 5'(TIMING_SHIFT));
  assign soft_full = s9_norm_i >>> SOFT_SHIFT;

  always_comb begin
    s9_ctx_next              = s9_ctx;
    s9_oscillator_next       = s9_oscillator;
    s9_oscillator_next.phase = s9_oscillator.phase + s9_oscillator.freq;
    s9_soft                  = '0;

    if (s9_work.process) begin
      // Second-order carrier loop
      s9_oscillator_next.phase = s9_oscillator.phase + s9_oscillator.freq + phase_step;
      if (freq_sum > (NCO_W + 1)'(32'sh7fffffff)) begin
        s9_oscillator_next.freq = {1'b0, {(NCO_W - 1) {1'b1}}};
      end else if (freq_sum < -(NCO_W + 1)'(33'sh080000000)) begin
        s9_oscillator_next.freq = {1'b1, {(NCO_W - 1) {1'b0}}};
      end else begin
        s9_oscillator_next.freq = NCO_W'(freq_sum);
      end

      // Early-late timing at a transition, then slip by one sample
      s9_ctx_next.last = COUNT_W'(NOMINAL_LAST);
      if (tracking && s9_ctx.decision_valid && s9_work.boundary_valid &&
          (s9_negative != s9_ctx.decision)) begin
        if (timing_sum >= timing_threshold) begin
          s9_ctx_next.last       = COUNT_W'(NOMINAL_LAST + 1);
          s9_ctx_next.timing_acc = '0;
        end else if (timing_sum <= -timing_threshold) begin
          s9_ctx_next.last       = COUNT_W'(NOMINAL_LAST - 1);
          s9_ctx_next.timing_acc = '0;
        end else begin
          s9_ctx_next.timing_acc = timing_sum;
        end
      end
      s9_ctx_next.decision       = s9_negative;
      s9_ctx_next.decision_valid = 1'b1;

      // Average the amplitude
      if (s9_ctx.amp_valid) begin
        s9_ctx_next.amp = s9_ctx.amp +
            AMP_W'(($signed({1'b0, s9_work.abs_i}) - $signed({1'b0, s9_ctx.amp})) >>> AMP_SHIFT);
      end else begin
        s9_ctx_next.amp = s9_work.magnitude;
      end
      s9_ctx_next.amp_valid = 1'b1;

      // Soft symbol, +/-4 at the mean amplitude
      if (soft_full > 7) begin
        s9_soft = 4'sd7;
      end else if (soft_full < -8) begin
        s9_soft = -4'sd8;
      end else begin
        s9_soft = SOFT_W'(soft_full);
      end
    end
  end

endmodule

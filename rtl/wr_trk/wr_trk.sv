// Carrier and timing tracking

module wr_trk
  import wr_pkg::*;
  import wr_trk_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          wr_tap_if.sink      taps,
          wr_symbol_if.source symbols,
          wr_event_if.source  events
);

  // Per-channel flags
  logic         [ NUM_CHANNELS-1:0] armed;
  logic         [ NUM_CHANNELS-1:0] fresh;
  logic         [ NUM_CHANNELS-1:0] retime;

  // Input decode
  logic                             tap_lane_state;
  logic                             tap_first_timing;
  logic                             tap_first_track;
  logic                             tap_armed;
  logic                             tap_accept;
  logic                             tap_combined;

  // Stages 1 to 4: derotation and accumulation
  logic                             s1_valid;
  logic                             s1_fresh;
  logic                             s1_retime;
  logic         [              3:0] s1_timing_offset;
  tag_t                             s1_tag;
  logic signed  [        TAP_W-1:0] s1_sample_i;
  logic signed  [        TAP_W-1:0] s1_sample_q;
  logic         [       GAIN_W-1:0] sample_gain          [1:7];
  logic         [              9:0] s1_phase_index;
  logic                             s2_valid;
  tag_t                             s2_tag;
  logic                             s3_valid;
  logic                             s3_fresh;
  logic                             s3_retime;
  tag_t                             s3_tag;
  logic                             s4_valid;
  tag_t                             s4_tag;
  oscillator_t                      s4_oscillator;
  // verilator lint_off UNUSEDSIGNAL
  // Lane 1, the combiner and the gain step take a few fields of the state as read.
  symbol_ctx_t                      s4_symbol;
  // verilator lint_on UNUSEDSIGNAL
  moments_t                         s4_moments;
  logic signed  [    ROTATED_W-1:0] s4_rotated_q;
  symbol_ctx_t                      s4_ctx;
  work_t                            s4_work;
  logic         [        AMP_W-1:0] s4_amp_use;

  // Lane 1 and the combiner
  logic signed  [     PROMPT_W-1:0] s4_prompt1_i;
  logic signed  [     PROMPT_W-1:0] s4_prompt1_q;
  logic signed  [       EDGE_W-1:0] s4_boundary0_q;
  logic signed  [       EDGE_W-1:0] s4_boundary1_i;
  logic signed  [       EDGE_W-1:0] s4_boundary1_q;
  logic                             s4_absent;
  symbol_ctx_t                      s4_ctx_combined;
  logic         [        AMP_W-1:0] s4_amp_use_combined;
  logic signed  [   COMBINED_W-1:0] s6_value_i;
  logic signed  [   COMBINED_W-1:0] s6_value_q;
  logic signed  [   COMBINED_W-1:0] s6_value_boundary;
  logic         [     OFFSET_W-1:0] s6_value_offset;
  logic         [        AMP_W-1:0] s6_abs_i;
  logic         [        AMP_W-1:0] s6_magnitude;
  logic signed  [     PROMPT_W-1:0] s6_prompt1_i;
  logic signed  [     PROMPT_W-1:0] s6_prompt1_q;
  logic         [       GAIN_W-1:0] s6_gain1;
  logic         [       GAIN_W-1:0] s8_gain1;
  logic                             frame_stage          [1:6];
  logic         [  LOOP_GAIN_W-1:0] tap_loop_kp;
  logic         [  LOOP_GAIN_W-1:0] tap_loop_ki;
  logic                             s9_rotate;
  logic         [      ANGLE_W-1:0] s9_delta;
  logic         [      SHARE_W-1:0] s10_b_share;
  oscillator_t                      s9_oscillator_turned;
  // verilator lint_off UNUSEDSIGNAL
  // The combiner's queue and status feed only the checker.
  logic                             combine_push;
  logic                             combine_ready;
  logic                             cover_both_weighted;
  logic                             cover_switch;
  logic                             cover_absent;
  logic                             cover_below_minimum;
  logic                             unused_tag;
  // verilator lint_on UNUSEDSIGNAL

  // Stages 5 to 9: normalisation and Es/N0
  logic                             s5_valid;
  tag_t                             s5_tag;
  oscillator_t                      s5_oscillator;
  symbol_ctx_t                      s5_ctx;
  moments_t                         s5_moments;
  work_t                            s5_work;
  logic         [        AMP_W-1:0] s5_amp_use;
  logic                             s6_valid;
  tag_t                             s6_tag;
  oscillator_t                      s6_oscillator;
  symbol_ctx_t                      s6_ctx;
  moments_t                         s6_moments;
  work_t                            s6_work;
  logic                             s7_valid;
  tag_t                             s7_tag;
  oscillator_t                      s7_oscillator;
  symbol_ctx_t                      s7_ctx;
  symbol_ctx_t                      s7_ctx_gained;
  moments_t                         s7_moments;
  late_work_t                       s7_work;
  logic                             s8_valid;
  tag_t                             s8_tag;
  oscillator_t                      s8_oscillator;
  symbol_ctx_t                      s8_ctx;
  moments_t                         s8_moments;
  late_work_t                       s8_work;
  logic signed  [       NORM_W-1:0] s8_norm_i;
  logic signed  [       NORM_W-1:0] s8_norm_q;
  logic signed  [       NORM_W-1:0] s8_norm_boundary;
  logic                             s9_valid;
  tag_t                             s9_tag;
  oscillator_t                      s9_oscillator;
  symbol_ctx_t                      s9_ctx;
  moments_t                         s9_moments;
  late_work_t                       s9_work;
  logic signed  [       NORM_W-1:0] s9_norm_i;
  logic signed  [       NORM_W-1:0] s9_norm_q;
  logic signed  [       NORM_W-1:0] s9_norm_boundary;

  // Stage 9 symbol step
  oscillator_t                      s9_oscillator_next;
  symbol_ctx_t                      s9_loop_ctx;
  symbol_ctx_t                      s9_ctx_next;
  logic                             s9_negative;
  logic         [       NORM_W-1:0] abs_norm_i;
  logic         [       NORM_W-1:0] abs_norm_q;
  logic         [       SOFT_W-1:0] s9_soft;
  logic                             s9_loss_of_lock;

  // Stages 10 and 11: write-back and output
  logic                             s10_valid;
  logic                             s10_process;
  out_tag_t                         s10_tag;
  oscillator_t                      s10_oscillator;
  symbol_ctx_t                      s10_ctx;
  logic         [       SOFT_W-1:0] s10_soft;
  logic         [       ESN0_W-1:0] s10_esn0;
  logic                             s10_loss_of_lock;
  logic                             s11_valid;
  logic         [    CHANNEL_W-1:0] s11_channel;
  moments_t                         s11_moments_next;

  logic signed  [        NCO_W-1:0] loop_offset;
  event_entry_t                     event_entry;
  event_entry_t                     event_head;
  logic                             event_push;
  // verilator lint_off UNUSEDSIGNAL
  // The event queue cannot fill, which the checker asserts.
  logic                             event_ready;
  logic         [EVENT_COUNT_W-1:0] event_count;
  // verilator lint_on UNUSEDSIGNAL

  // Decode the tap
  assign tap_lane_state = (taps.token.state == ST_TIMING) || (taps.token.state == ST_TRACK) ||
      (taps.token.state == ST_FRAME);
  assign tap_first_timing = taps.token.first && (taps.token.state == ST_TIMING);
  assign tap_first_track = taps.token.first && (taps.token.state == ST_TRACK);
  assign tap_armed = tap_first_timing ||
      (armed[taps.token.channel] && !(taps.token.first && !tap_lane_state));
  assign tap_accept = taps.valid && taps.track_valid && tap_lane_state && tap_armed;
  assign tap_combined = (taps.token.cfg.antenna == ANTENNA_COMBINED);

  // Halve the loop bandwidth in FRAME
  always_comb begin
    tap_loop_kp = taps.token.cfg.loop_kp;
    tap_loop_ki = taps.token.cfg.loop_ki;
    if (taps.token.state == ST_FRAME) begin
      tap_loop_kp = loop_gain_plus(taps.token.cfg.loop_kp, FRAME_KP_STEP);
      tap_loop_ki = loop_gain_plus(taps.token.cfg.loop_ki, FRAME_KI_STEP);
    end
  end

  // Track the flags of each channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed  <= '0;
      fresh  <= '0;
      retime <= '0;
    end else if (taps.valid) begin
      if (taps.token.first) begin
        if (tap_first_timing) begin
          armed[taps.token.channel]  <= 1'b1;
          fresh[taps.token.channel]  <= 1'b1;
          retime[taps.token.channel] <= 1'b0;
        end else if (tap_first_track) begin
          retime[taps.token.channel] <= 1'b1;
        end else if (!tap_lane_state) begin
          armed[taps.token.channel] <= 1'b0;
        end
      end
      if (tap_accept) begin
        fresh[taps.token.channel] <= 1'b0;
        if (taps.token.state == ST_TRACK) begin
          retime[taps.token.channel] <= 1'b0;
        end
      end
    end
  end

  // Stage 1: register the tap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= tap_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (tap_accept) begin
      s1_fresh <= tap_first_timing || fresh[taps.token.channel];
      s1_retime <= (tap_first_track || retime[taps.token.channel]) &&
          (taps.token.state == ST_TRACK) && !tap_first_timing;
      s1_tag.channel <= taps.token.channel;
      s1_tag.epoch <= taps.token.epoch;
      s1_tag.frame <= taps.token.frame;
      s1_tag.stamp <= taps.stamp;
      s1_tag.tracking <= (taps.token.state != ST_TIMING);
      s1_tag.word_shift <= 3'd7 - ((taps.token.cfg.rate > 3'd5) ? 3'd5 : taps.token.cfg.rate);
      s1_tag.loop_kp <= tap_loop_kp;
      s1_tag.loop_ki <= tap_loop_ki;
      s1_tag.timing_gain <= taps.token.cfg.timing_gain;
      s1_tag.lock_windows <= taps.token.cfg.lock_windows;
      s1_tag.nco_word <= taps.token.nco_word;
      s1_tag.combined <= tap_combined;
      s1_tag.antenna_b <= (taps.token.cfg.antenna == ANTENNA_B);
      s1_tag.span <= taps.token.cfg.combine_span;
      s1_timing_offset <= taps.token.timing_offset;
      s1_sample_i <= taps.track_i;
      s1_sample_q <= taps.track_q;
      sample_gain[1] <= taps.gain;
      frame_stage[1] <= (taps.token.state == ST_FRAME);
    end
  end

  // Stages 2 to 6: whether the slot is in FRAME, for the combiner
  always_ff @(posedge clk) begin
    frame_stage[2:6] <= frame_stage[1:5];
  end

  // Stages 1 to 4: read the contexts, derotate and add the sample
  wr_trk_sample u_sample (
      .clk             (clk),
      .tap_read        (tap_accept),
      .tap_channel     (taps.token.channel),
      .s1_fresh        (s1_fresh),
      .s1_retime       (s1_retime),
      .s1_timing_offset(s1_timing_offset),
      .s1_sample_i     (s1_sample_i),
      .s1_sample_q     (s1_sample_q),
      .s2_valid        (s2_valid),
      .s2_channel      (s2_tag.channel),
      .s3_sample_gain  (sample_gain[3]),
      .s10_write       (s10_valid),
      .s10_channel     (s10_tag.channel),
      .s10_oscillator  (s10_oscillator),
      .s10_ctx         (s10_ctx),
      .s11_write       (s11_valid),
      .s11_channel     (s11_channel),
      .s11_moments     (s11_moments_next),
      .s1_phase_index  (s1_phase_index),
      .s3_fresh        (s3_fresh),
      .s3_retime       (s3_retime),
      .s4_oscillator   (s4_oscillator),
      .s4_symbol       (s4_symbol),
      .s4_moments      (s4_moments),
      .s4_rotated_q    (s4_rotated_q),
      .s4_ctx          (s4_ctx),
      .s4_work         (s4_work),
      .s4_amp_use      (s4_amp_use)
  );

  // Stages 2 to 4: carry the slot's tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_tag <= s1_tag;
    s3_tag <= s2_tag;
    s4_tag <= s3_tag;
  end

  // Lane 1 in lockstep with lane 0, for combined channels only
  wr_trk_lane1 u_lane1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .tap_enable    (tap_accept && tap_combined),
      .tap_valid     (taps.lane1_valid),
      .tap_i         (taps.lane1_track_i),
      .tap_q         (taps.lane1_track_q),
      .tap_gain      (taps.lane1_gain),
      .s1_phase_index(s1_phase_index),
      .s2_read       (s2_valid && s2_tag.combined),
      .s2_channel    (s2_tag.channel),
      .s3_fresh      (s3_fresh),
      .s3_retime     (s3_retime),
      .s3_enable     (s3_valid && s3_tag.combined),
      .s4_count      (s4_symbol.count),
      .s4_last       (s4_symbol.last),
      .s4_partial    (s4_symbol.partial),
      .s4_rotated0_q (s4_rotated_q),
      .s7_rescale    (s7_ctx.count != '0),
      .s8_write      (s8_valid && s8_tag.combined),
      .s8_channel    (s8_tag.channel),
      .s4_prompt1_i  (s4_prompt1_i),
      .s4_prompt1_q  (s4_prompt1_q),
      .s4_boundary0_q(s4_boundary0_q),
      .s4_boundary1_i(s4_boundary1_i),
      .s4_boundary1_q(s4_boundary1_q),
      .s4_absent     (s4_absent),
      .s6_prompt1_i  (s6_prompt1_i),
      .s6_prompt1_q  (s6_prompt1_q),
      .s6_gain1      (s6_gain1),
      .s8_gain1      (s8_gain1)
  );

  // Weigh the lanes at a symbol end and run the combiner
  wr_trk_join u_join (
      .clk                (clk),
      .rst_n              (rst_n),
      .tap_read           (tap_accept && tap_combined),
      .tap_channel        (taps.token.channel),
      .s4_combined        (s4_tag.combined),
      .s4_antenna_b       (s4_tag.antenna_b),
      .s4_amp_valid       (s4_symbol.amp_valid),
      .s4_amp_combined    (s4_symbol.amp_combined),
      .s4_rotated         (s4_symbol.rotated),
      .s4_count           (s4_symbol.count),
      .s4_ctx             (s4_ctx),
      .s4_amp_use         (s4_amp_use),
      .s4_process         (s4_work.process),
      .s4_prompt0_i       (s4_work.prompt_i),
      .s4_prompt0_q       (s4_work.prompt_q),
      .s4_boundary0_i     (s4_work.boundary),
      .s4_magnitude       (s4_work.magnitude),
      .s4_absent          (s4_absent),
      .s4_prompt1_i       (s4_prompt1_i),
      .s4_prompt1_q       (s4_prompt1_q),
      .s4_boundary0_q     (s4_boundary0_q),
      .s4_boundary1_i     (s4_boundary1_i),
      .s4_boundary1_q     (s4_boundary1_q),
      .s6_valid           (s6_valid),
      .s6_channel         (s6_tag.channel),
      .s6_combined        (s6_tag.combined),
      .s6_span            (s6_tag.span),
      .s6_frame           (frame_stage[6]),
      .s6_process         (s6_work.process),
      .s6_prompt0_i       (s6_work.prompt_i),
      .s6_prompt0_q       (s6_work.prompt_q),
      .s6_boundary0_i     (s6_work.boundary),
      .s6_abs_i0          (s6_work.abs_i),
      .s6_magnitude0      (s6_work.magnitude),
      .s6_gain0           (s6_ctx.gain),
      .s6_prompt1_i       (s6_prompt1_i),
      .s6_prompt1_q       (s6_prompt1_q),
      .s6_gain1           (s6_gain1),
      .s8_write           (s8_valid && s8_tag.combined),
      .s8_channel         (s8_tag.channel),
      .s8_gain0           (s8_ctx.gain),
      .s8_gain1           (s8_gain1),
      .s4_ctx_combined    (s4_ctx_combined),
      .s4_amp_use_combined(s4_amp_use_combined),
      .s6_value_i         (s6_value_i),
      .s6_value_q         (s6_value_q),
      .s6_value_boundary  (s6_value_boundary),
      .s6_value_offset    (s6_value_offset),
      .s6_abs_i           (s6_abs_i),
      .s6_magnitude       (s6_magnitude),
      .s9_rotate          (s9_rotate),
      .s9_delta           (s9_delta),
      .s10_b_share        (s10_b_share),
      .combine_push       (combine_push),
      .combine_ready      (combine_ready),
      .cover_both_weighted(cover_both_weighted),
      .cover_switch       (cover_switch),
      .cover_absent       (cover_absent),
      .cover_below_minimum(cover_below_minimum)
  );

  // Stages 5 to 9: carry the sample through the normalisation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
      s6_valid <= 1'b0;
      s7_valid <= 1'b0;
      s8_valid <= 1'b0;
      s9_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
      s6_valid <= s5_valid;
      s7_valid <= s6_valid;
      s8_valid <= s7_valid;
      s9_valid <= s8_valid;
    end
  end

  always_ff @(posedge clk) begin
    s5_tag                 <= s4_tag;
    s5_oscillator          <= s4_oscillator;
    s5_ctx                 <= s4_ctx_combined;
    s5_moments             <= s4_moments;
    s5_work                <= s4_work;
    s5_amp_use             <= s4_amp_use_combined;
    s6_tag                 <= s5_tag;
    s6_oscillator          <= s5_oscillator;
    s6_ctx                 <= s5_ctx;
    s6_moments             <= s5_moments;
    s6_work                <= s5_work;
    s7_tag                 <= s6_tag;
    s7_oscillator          <= s6_oscillator;
    s7_ctx                 <= s6_ctx;
    s7_moments             <= s6_moments;
    s7_work.process        <= s6_work.process;
    s7_work.negative       <= s6_value_i < 0;
    s7_work.abs_i          <= s6_abs_i;
    s7_work.magnitude      <= s6_magnitude;
    s7_work.boundary_valid <= s6_work.boundary_valid;
    s8_tag                 <= s7_tag;
    s8_oscillator          <= s7_oscillator;
    s8_ctx                 <= s7_ctx_gained;
    s8_moments             <= s7_moments;
    s8_work                <= s7_work;
    s9_tag                 <= s8_tag;
    s9_oscillator          <= s8_oscillator;
    s9_ctx                 <= s8_ctx;
    s9_moments             <= s8_moments;
    s9_work                <= s8_work;
    s9_norm_i              <= s8_norm_i;
    s9_norm_q              <= s8_norm_q;
    s9_norm_boundary       <= s8_norm_boundary;
  end

  // Stages 4 to 8: follow the AGC gain and normalise the prompt and the boundary sum
  always_ff @(posedge clk) begin
    sample_gain[2:7] <= sample_gain[1:6];
  end

  wr_trk_normalise u_normalise (
      .clk              (clk),
      .s4_sample_gain   (sample_gain[4]),
      .s4_context_gain  (s4_symbol.gain),
      .s5_prompt_i      (s5_ctx.prompt_i),
      .s5_prompt_q      (s5_ctx.prompt_q),
      .s5_amp           (s5_ctx.amp),
      .s5_amp_use       (s5_amp_use),
      .s6_value_i       (s6_value_i),
      .s6_value_q       (s6_value_q),
      .s6_value_boundary(s6_value_boundary),
      .s6_value_offset  (s6_value_offset),
      .s7_sample_gain   (sample_gain[7]),
      .s7_combined      (s7_tag.combined),
      .s7_ctx           (s7_ctx),
      .s7_ctx_gained    (s7_ctx_gained),
      .s8_norm_i        (s8_norm_i),
      .s8_norm_q        (s8_norm_q),
      .s8_norm_boundary (s8_norm_boundary)
  );

  // Stages 5 to 10: Es/N0 from the moments
  wr_trk_esn0 u_esn0 (
      .clk             (clk),
      .s5_mu_root      (s5_moments.mu[MU_W-1:MU_ROOT_SHIFT]),
      .s7_m2           (s7_moments.m2),
      .s9_moments_valid(s9_moments.valid),
      .s10_esn0        (s10_esn0)
  );

  // Stage 9: loop filter, timing slip, amplitude, lock detector and soft symbol
  assign s9_negative = s9_work.negative;
  assign abs_norm_i  = NORM_W'(s9_norm_i < 0 ? -s9_norm_i : s9_norm_i);
  assign abs_norm_q  = NORM_W'(s9_norm_q < 0 ? -s9_norm_q : s9_norm_q);

  wr_trk_loop u_loop (
      .tracking          (s9_tag.tracking),
      .loop_kp           (s9_tag.loop_kp),
      .loop_ki           (s9_tag.loop_ki),
      .timing_gain       (s9_tag.timing_gain),
      .s9_work           (s9_work),
      .s9_ctx            (s9_ctx),
      .s9_oscillator     (s9_oscillator),
      .s9_norm_i         (s9_norm_i),
      .s9_norm_q         (s9_norm_q),
      .s9_norm_boundary  (s9_norm_boundary),
      .s9_oscillator_next(s9_oscillator_next),
      .s9_ctx_next       (s9_loop_ctx),
      .s9_soft           (s9_soft)
  );

  // The loop leaves the lock fields as read, so the lock detector takes the loop's state
  wr_trk_lock u_lock (
      .symbol_end     (s9_work.process),
      .tracking       (s9_tag.tracking),
      .lock_windows   (s9_tag.lock_windows),
      .abs_norm_i     (abs_norm_i),
      .abs_norm_q     (abs_norm_q),
      .s9_ctx         (s9_loop_ctx),
      .s9_ctx_next    (s9_ctx_next),
      .s9_loss_of_lock(s9_loss_of_lock)
  );

  assign unused_tag = ^{s9_tag.combined, s9_tag.antenna_b, s9_tag.span};

  // Turn the loop by the angle between the old and the new reference lane
  always_comb begin
    s9_oscillator_turned = s9_oscillator_next;
    if (s9_work.process && s9_rotate) begin
      s9_oscillator_turned.phase = s9_oscillator_next.phase +
          {s9_delta, {(NCO_W - ANGLE_W) {1'b0}}};
    end
  end

  // Stages 9 to 11: update the Es/N0 moments
  wr_trk_moments u_moments (
      .clk             (clk),
      .symbol_end      (s9_work.process),
      .s9_negative     (s9_negative),
      .decision_valid  (s9_ctx.decision_valid),
      .decision        (s9_ctx.decision),
      .abs_norm_i      (abs_norm_i),
      .s9_moments      (s9_moments),
      .s11_moments_next(s11_moments_next)
  );

  // Stage 10: write the oscillator and symbol state, send the symbol and any event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s10_valid <= 1'b0;
      s11_valid <= 1'b0;
    end else begin
      s10_valid <= s9_valid;
      s11_valid <= s10_valid;
    end
  end

  always_ff @(posedge clk) begin
    s10_process        <= s9_work.process;
    s10_tag.channel    <= s9_tag.channel;
    s10_tag.epoch      <= s9_tag.epoch;
    s10_tag.frame      <= s9_tag.frame;
    s10_tag.stamp      <= s9_tag.stamp;
    s10_tag.tracking   <= s9_tag.tracking;
    s10_tag.word_shift <= s9_tag.word_shift;
    s10_tag.nco_word   <= s9_tag.nco_word;
    s10_oscillator     <= s9_oscillator_turned;
    s10_ctx            <= s9_ctx_next;
    s10_soft           <= s9_soft;
    s10_loss_of_lock   <= s9_loss_of_lock;
    s11_channel        <= s10_tag.channel;
  end

  // Register the symbol at the output
  assign loop_offset = s10_oscillator.freq >>> s10_tag.word_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbols.valid <= 1'b0;
    end else begin
      symbols.valid <= s10_valid && s10_process && s10_tag.tracking;
    end
  end

  always_ff @(posedge clk) begin
    if (s10_valid && s10_process) begin
      symbols.symbol.channel    <= s10_tag.channel;
      symbols.symbol.epoch      <= s10_tag.epoch;
      symbols.symbol.soft_value <= s10_soft;
      symbols.symbol.frame      <= s10_tag.frame;
      symbols.symbol.stamp      <= s10_tag.stamp;
      symbols.symbol.loop_word  <= s10_tag.nco_word + loop_offset;
      symbols.symbol.esn0       <= s10_esn0;
      symbols.symbol.locked     <= s10_ctx.locked;
      symbols.symbol.b_share    <= s10_b_share;
    end
  end

  assign event_push  = s10_valid && s10_loss_of_lock;
  assign event_entry = '{channel: s10_tag.channel, epoch: s10_tag.epoch, frame: s10_tag.frame};

  // Queue events until wr_ctx takes them. A channel has at most one waiting, so none is lost.
  wr_fifo #(
      .WIDTH($bits(event_entry_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_event_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (event_push),
      .in_ready (event_ready),
      .in_data  (event_entry),
      .out_valid(events.valid),
      .out_ready(events.ready),
      .out_data (event_head),
      .count    (event_count)
  );

  // Expand the queued entry into an event
  always_comb begin
    events.event_word         = '0;
    events.event_word.code    = EV_LOSS_OF_LOCK;
    events.event_word.channel = event_head.channel;
    events.event_word.epoch   = event_head.epoch;
    events.event_word.frame   = event_head.frame;
  end

endmodule

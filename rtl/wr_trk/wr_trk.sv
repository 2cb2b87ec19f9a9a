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

  // Stages 1 to 4: derotation
  logic                             s1_valid;
  logic                             s1_fresh;
  logic                             s1_retime;
  logic         [              3:0] s1_timing_offset;
  tag_t                             s1_tag;
  logic signed  [        TAP_W-1:0] s1_sample_i;
  logic signed  [        TAP_W-1:0] s1_sample_q;
  logic         [       GAIN_W-1:0] sample_gain        [1:9];
  oscillator_t                      oscillator_read;
  oscillator_t                      s1_oscillator;

  logic                             s2_valid;
  logic                             s2_fresh;
  logic                             s2_retime;
  logic         [              3:0] s2_timing_offset;
  tag_t                             s2_tag;
  oscillator_t                      s2_oscillator;

  logic                             s3_valid;
  logic                             s3_fresh;
  logic                             s3_retime;
  logic         [              3:0] s3_timing_offset;
  tag_t                             s3_tag;
  oscillator_t                      s3_oscillator;

  logic                             s4_valid;
  tag_t                             s4_tag;
  oscillator_t                      s4_oscillator;
  logic signed  [    ROTATED_W-1:0] rotated_i;
  logic signed  [    ROTATED_W-1:0] rotated_q;
  symbol_ctx_t                      symbol_read;
  moments_t                         moments_read;
  symbol_ctx_t                      s3_ctx;
  moments_t                         s3_moments;
  symbol_ctx_t                      s4_symbol;
  moments_t                         s4_moments_read;

  // Stage 4 accumulation
  symbol_ctx_t                      s4_ctx;
  work_t                            s4_work;
  logic         [        AMP_W-1:0] s4_amp_use;

  // Stages 5 and 6: lane combination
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
  logic         [        AMP_W-1:0] s6_amp_use;

  // Stages 7 to 11: normalisation and Es/N0
  logic                             s7_valid;
  tag_t                             s7_tag;
  oscillator_t                      s7_oscillator;
  symbol_ctx_t                      s7_ctx;
  moments_t                         s7_moments;
  work_t                            s7_work;
  logic         [        AMP_W-1:0] s7_amp_use;

  logic                             s8_valid;
  tag_t                             s8_tag;
  oscillator_t                      s8_oscillator;
  symbol_ctx_t                      s8_ctx;
  moments_t                         s8_moments;
  work_t                            s8_work;
  logic         [             15:0] amp_mantissa;
  logic         [    AMP_EXP_W-1:0] amp_exponent;

  logic                             s9_valid;
  tag_t                             s9_tag;
  oscillator_t                      s9_oscillator;
  symbol_ctx_t                      s9_ctx;
  symbol_ctx_t                      s9_ctx_gained;
  logic signed  [     PROMPT_W-1:0] s9_gained_prompt_i;
  logic signed  [     PROMPT_W-1:0] s9_gained_prompt_q;
  logic         [        AMP_W-1:0] s9_gained_amp;
  logic         [       GAIN_W-1:0] s9_gained_gain;
  moments_t                         s9_moments;
  late_work_t                       s9_work;

  logic                             s10_valid;
  tag_t                             s10_tag;
  oscillator_t                      s10_oscillator;
  symbol_ctx_t                      s10_ctx;
  moments_t                         s10_moments;
  late_work_t                       s10_work;
  logic signed  [       NORM_W-1:0] norm_i;
  logic signed  [       NORM_W-1:0] norm_q;
  logic signed  [       NORM_W-1:0] norm_boundary;

  logic                             s11_valid;
  tag_t                             s11_tag;
  oscillator_t                      s11_oscillator;
  symbol_ctx_t                      s11_ctx;
  moments_t                         s11_moments;
  late_work_t                       s11_work;
  logic signed  [       NORM_W-1:0] s11_norm_i;
  logic signed  [       NORM_W-1:0] s11_norm_q;
  logic signed  [       NORM_W-1:0] s11_norm_boundary;

  // Stage 11 symbol step
  oscillator_t                      s11_oscillator_next;
  symbol_ctx_t                      s11_loop_ctx;
  symbol_ctx_t                      s11_ctx_next;
  logic                             s11_negative;
  logic         [       NORM_W-1:0] abs_norm_i;
  logic         [       NORM_W-1:0] abs_norm_q;
  logic         [       SOFT_W-1:0] s11_soft;
  logic                             s11_loss_of_lock;

  // Stages 12 and 13: write-back and output
  logic                             s12_valid;
  logic                             s12_process;
  out_tag_t                         s12_tag;
  oscillator_t                      s12_oscillator;
  symbol_ctx_t                      s12_ctx;
  logic         [       SOFT_W-1:0] s12_soft;
  logic         [       ESN0_W-1:0] s12_esn0;
  logic                             s12_loss_of_lock;
  logic                             s13_valid;
  logic         [    CHANNEL_W-1:0] s13_channel;
  moments_t                         s13_moments_next;

  logic signed  [        NCO_W-1:0] loop_offset;
  event_entry_t                     event_entry;
  event_entry_t                     event_head;
  logic                             event_push;
  // verilator lint_off UNUSEDSIGNAL
  // The event queue cannot fill, which the checker asserts, and the write ports never read.
  logic                             event_ready;
  logic         [EVENT_COUNT_W-1:0] event_count;
  logic         [ OSCILLATOR_W-1:0] oscillator_unused;
  logic         [ SYMBOL_CTX_W-1:0] symbol_unused;
  logic         [    MOMENTS_W-1:0] moments_unused;
  // verilator lint_on UNUSEDSIGNAL


  // Decode the tap
  assign tap_lane_state = (taps.token.state == ST_TIMING) || (taps.token.state == ST_TRACK) ||
      (taps.token.state == ST_FRAME);
  assign tap_first_timing = taps.token.first && (taps.token.state == ST_TIMING);
  assign tap_first_track = taps.token.first && (taps.token.state == ST_TRACK);
  assign tap_armed = tap_first_timing ||
      (armed[taps.token.channel] && !(taps.token.first && !tap_lane_state));
  assign tap_accept = taps.valid && taps.track_valid && tap_lane_state && tap_armed;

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

  // Stage 1: register the tap, read the oscillator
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
      s1_tag.loop_kp <= taps.token.cfg.loop_kp;
      s1_tag.loop_ki <= taps.token.cfg.loop_ki;
      s1_tag.timing_gain <= taps.token.cfg.timing_gain;
      s1_tag.lock_windows <= taps.token.cfg.lock_windows;
      s1_tag.nco_word <= taps.token.nco_word;
      s1_timing_offset <= taps.token.timing_offset;
      s1_sample_i <= taps.track_i;
      s1_sample_q <= taps.track_q;
      sample_gain[1] <= taps.gain;
    end
  end

  wr_ram_2p #(
      .WIDTH(OSCILLATOR_W),
      .DEPTH(NUM_CHANNELS)
  ) u_oscillator_ram (
      .clk    (clk),
      .a_en   (tap_accept),
      .a_we   (1'b0),
      .a_addr (taps.token.channel),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata(oscillator_read),
      .b_en   (s12_valid),
      .b_we   (1'b1),
      .b_addr (s12_tag.channel),
      .b_wdata(s12_oscillator),
      .b_wmask('1),
      .b_rdata(oscillator_unused)
  );

  // Stages 2 to 4: derotate, starting a fresh channel at phase and frequency zero
  assign s1_oscillator = s1_fresh ? '0 : oscillator_read;

  wr_trk_rotator #(
      .OUT_W(ROTATED_W)
  ) u_rotator (
      .clk        (clk),
      .phase_index(s1_oscillator.phase[NCO_W-1:NCO_W-10]),
      .sample_i   (s1_sample_i),
      .sample_q   (s1_sample_q),
      .rotated_i  (rotated_i),
      .rotated_q  (rotated_q)
  );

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
    s2_fresh         <= s1_fresh;
    s2_retime        <= s1_retime;
    s2_tag           <= s1_tag;
    s2_timing_offset <= s1_timing_offset;
    s2_oscillator    <= s1_oscillator;
    s3_fresh         <= s2_fresh;
    s3_retime        <= s2_retime;
    s3_tag           <= s2_tag;
    s3_timing_offset <= s2_timing_offset;
    s3_oscillator    <= s2_oscillator;
    s4_tag           <= s3_tag;
    s4_oscillator    <= s3_oscillator;
    s4_symbol        <= s3_ctx;
    s4_moments_read  <= s3_moments;
  end

  // Read the symbol state and moments at stage 2 and register them at stage 4, so the macro's
  // access time stays out of the accumulation
  wr_ram_2p #(
      .WIDTH(SYMBOL_CTX_W),
      .DEPTH(NUM_CHANNELS)
  ) u_symbol_ram (
      .clk    (clk),
      .a_en   (s2_valid),
      .a_we   (1'b0),
      .a_addr (s2_tag.channel),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata(symbol_read),
      .b_en   (s12_valid),
      .b_we   (1'b1),
      .b_addr (s12_tag.channel),
      .b_wdata(s12_ctx),
      .b_wmask('1),
      .b_rdata(symbol_unused)
  );

  wr_ram_2p #(
      .WIDTH(MOMENTS_W),
      .DEPTH(NUM_CHANNELS)
  ) u_moments_ram (
      .clk    (clk),
      .a_en   (s2_valid),
      .a_we   (1'b0),
      .a_addr (s2_tag.channel),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata(moments_read),
      .b_en   (s13_valid),
      .b_we   (1'b1),
      .b_addr (s13_channel),
      .b_wdata(s13_moments_next),
      .b_wmask('1),
      .b_rdata(moments_unused)
  );

  // Stage 3: start or retime the channel as its state comes out of the RAM
  always_comb begin
    s3_ctx = symbol_read;
    s3_moments = moments_read;
    if (s3_fresh) begin
      s3_ctx       = '0;
      s3_ctx.count = COUNT_W'(NOMINAL_LAST - TENTATIVE_OFFSET);
      s3_ctx.last  = COUNT_W'(NOMINAL_LAST);
      s3_ctx.gain  = sample_gain[3];
      s3_moments   = '0;
    end
    if (s3_retime) begin
      s3_ctx.count = COUNT_W'(NOMINAL_LAST) - COUNT_W'(4'(s3_timing_offset - s3_ctx.sample_index));
      s3_ctx.last = COUNT_W'(NOMINAL_LAST);
      s3_ctx.prompt_i = '0;
      s3_ctx.prompt_q = '0;
      s3_ctx.partial = 1'b1;
      s3_ctx.boundary_valid = 1'b0;
      s3_ctx.decision_valid = 1'b0;
      s3_ctx.timing_acc = '0;
      s3_ctx.lock_count = '0;
      s3_ctx.lock_sum = '0;
      s3_ctx.mag_sum = '0;
      s3_ctx.fail_count = '0;
      s3_ctx.lol_sent = 1'b0;
      s3_moments.valid = 1'b0;
      s3_moments.count = '0;
    end
  end

  // Stage 4: add the sample to the prompt, early and late sums
  wr_trk_accum u_accum (
      .rotated_i (rotated_i),
      .rotated_q (rotated_q),
      .s4_symbol (s4_symbol),
      .s4_ctx    (s4_ctx),
      .s4_work   (s4_work),
      .s4_amp_use(s4_amp_use)
  );

  // Stages 5 to 11: carry the sample through the combination and the normalisation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
      s6_valid <= 1'b0;
      s7_valid <= 1'b0;
      s8_valid <= 1'b0;
      s9_valid <= 1'b0;
      s10_valid <= 1'b0;
      s11_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
      s6_valid <= s5_valid;
      s7_valid <= s6_valid;
      s8_valid <= s7_valid;
      s9_valid <= s8_valid;
      s10_valid <= s9_valid;
      s11_valid <= s10_valid;
    end
  end

  always_ff @(posedge clk) begin
    s5_tag                 <= s4_tag;
    s5_oscillator          <= s4_oscillator;
    s5_ctx                 <= s4_ctx;
    s5_moments             <= s4_moments_read;
    s5_work                <= s4_work;
    s5_amp_use             <= s4_amp_use;
    s6_tag                 <= s5_tag;
    s6_oscillator          <= s5_oscillator;
    s6_ctx                 <= s5_ctx;
    s6_moments             <= s5_moments;
    s6_work                <= s5_work;
    s6_amp_use             <= s5_amp_use;
    s7_tag                 <= s6_tag;
    s7_oscillator          <= s6_oscillator;
    s7_ctx                 <= s6_ctx;
    s7_moments             <= s6_moments;
    s7_work                <= s6_work;
    s7_amp_use             <= s6_amp_use;
    s8_tag                 <= s7_tag;
    s8_oscillator          <= s7_oscillator;
    s8_ctx                 <= s7_ctx;
    s8_moments             <= s7_moments;
    s8_work                <= s7_work;
    s9_tag                 <= s8_tag;
    s9_oscillator          <= s8_oscillator;
    s9_ctx                 <= s8_ctx;
    s9_moments             <= s8_moments;
    s9_work.process        <= s8_work.process;
    s9_work.negative       <= s8_work.prompt_i < 0;
    s9_work.abs_i          <= s8_work.abs_i;
    s9_work.magnitude      <= s8_work.magnitude;
    s9_work.boundary_valid <= s8_work.boundary_valid;
    s10_tag                 <= s9_tag;
    s10_oscillator          <= s9_oscillator;
    s10_ctx                 <= s9_ctx_gained;
    s10_moments             <= s9_moments;
    s10_work                <= s9_work;
    s11_tag                 <= s10_tag;
    s11_oscillator          <= s10_oscillator;
    s11_ctx                 <= s10_ctx;
    s11_moments             <= s10_moments;
    s11_work                <= s10_work;
    s11_norm_i              <= norm_i;
    s11_norm_q              <= norm_q;
    s11_norm_boundary       <= norm_boundary;
  end

  // Stages 6 to 9: bring the prompt and the amplitude to a new AGC gain
  always_ff @(posedge clk) begin
    sample_gain[2:9] <= sample_gain[1:8];
  end

  wr_trk_gain u_gain (
      .clk            (clk),
      .s6_sample_gain (sample_gain[6]),
      .s6_context_gain(s6_ctx.gain),
      .s7_prompt_i    (s7_ctx.prompt_i),
      .s7_prompt_q    (s7_ctx.prompt_q),
      .s7_amp         (s7_ctx.amp),
      .s9_prompt_i    (s9_gained_prompt_i),
      .s9_prompt_q    (s9_gained_prompt_q),
      .s9_amp         (s9_gained_amp),
      .s9_gain        (s9_gained_gain)
  );

  // A symbol's last sample leaves the change to the next sample, so the amplitude update at
  // stage 11 never meets a rescale
  always_comb begin
    s9_ctx_gained = s9_ctx;
    if (sample_gain[9] != s9_ctx.gain && s9_ctx.count != '0) begin
      s9_ctx_gained.prompt_i = s9_gained_prompt_i;
      s9_ctx_gained.prompt_q = s9_gained_prompt_q;
      s9_ctx_gained.amp      = s9_gained_amp;
      s9_ctx_gained.gain     = s9_gained_gain;
    end
  end

  // Stage 7: reciprocal of the amplitude
  wr_trk_recip #(
      .VALUE_W   (AMP_W),
      .EXPONENT_W(AMP_EXP_W)
  ) u_amp_recip (
      .clk     (clk),
      .value   (s7_amp_use),
      .mantissa(amp_mantissa),
      .exponent(amp_exponent)
  );

  // Stages 7 to 12: Es/N0 from the moments
  wr_trk_esn0 u_esn0 (
      .clk             (clk),
      .s7_mu_root      (s7_moments.mu[MU_W-1:MU_ROOT_SHIFT]),
      .s9_m2           (s9_moments.m2),
      .s11_moments_valid(s11_moments.valid),
      .s12_esn0        (s12_esn0)
  );

  // Stages 8 to 10: normalise the prompt and the boundary sum
  wr_trk_scale #(
      .VALUE_W   (PROMPT_W),
      .EXPONENT_W(AMP_EXP_W),
      .SHIFT     (15 - NORM_BITS),
      .OUT_W     (NORM_W)
  ) u_scale_i (
      .clk     (clk),
      .value   (s8_work.prompt_i),
      .mantissa(amp_mantissa),
      .exponent(amp_exponent),
      .scaled  (norm_i)
  );

  wr_trk_scale #(
      .VALUE_W   (PROMPT_W),
      .EXPONENT_W(AMP_EXP_W),
      .SHIFT     (15 - NORM_BITS),
      .OUT_W     (NORM_W)
  ) u_scale_q (
      .clk     (clk),
      .value   (s8_work.prompt_q),
      .mantissa(amp_mantissa),
      .exponent(amp_exponent),
      .scaled  (norm_q)
  );

  wr_trk_scale #(
      .VALUE_W   (EDGE_W),
      .EXPONENT_W(AMP_EXP_W),
      .SHIFT     (15 - NORM_BITS),
      .OUT_W     (NORM_W)
  ) u_scale_boundary (
      .clk     (clk),
      .value   (s8_work.boundary),
      .mantissa(amp_mantissa),
      .exponent(amp_exponent),
      .scaled  (norm_boundary)
  );

  // Stage 11: loop filter, timing slip, amplitude, lock detector and soft symbol
  assign s11_negative = s11_work.negative;
  assign abs_norm_i  = NORM_W'(s11_norm_i < 0 ? -s11_norm_i : s11_norm_i);
  assign abs_norm_q  = NORM_W'(s11_norm_q < 0 ? -s11_norm_q : s11_norm_q);

  wr_trk_loop u_loop (
      .tracking          (s11_tag.tracking),
      .loop_kp           (s11_tag.loop_kp),
      .loop_ki           (s11_tag.loop_ki),
      .timing_gain       (s11_tag.timing_gain),
      .s11_work           (s11_work),
      .s11_ctx            (s11_ctx),
      .s11_oscillator     (s11_oscillator),
      .s11_norm_i         (s11_norm_i),
      .s11_norm_q         (s11_norm_q),
      .s11_norm_boundary  (s11_norm_boundary),
      .s11_oscillator_next(s11_oscillator_next),
      .s11_ctx_next       (s11_loop_ctx),
      .s11_soft           (s11_soft)
  );

  // The loop leaves the lock fields as read, so the lock detector takes the loop's state
  wr_trk_lock u_lock (
      .symbol_end     (s11_work.process),
      .tracking       (s11_tag.tracking),
      .lock_windows   (s11_tag.lock_windows),
      .abs_norm_i     (abs_norm_i),
      .abs_norm_q     (abs_norm_q),
      .s11_ctx         (s11_loop_ctx),
      .s11_ctx_next    (s11_ctx_next),
      .s11_loss_of_lock(s11_loss_of_lock)
  );

  // Stages 11 to 13: update the Es/N0 moments
  wr_trk_moments u_moments (
      .clk             (clk),
      .symbol_end      (s11_work.process),
      .s11_negative     (s11_negative),
      .decision_valid  (s11_ctx.decision_valid),
      .decision        (s11_ctx.decision),
      .abs_norm_i      (abs_norm_i),
      .s11_moments      (s11_moments),
      .s13_moments_next(s13_moments_next)
  );

  // Stage 12: write the oscillator and symbol state, send the symbol and any event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s12_valid <= 1'b0;
      s13_valid <= 1'b0;
    end else begin
      s12_valid <= s11_valid;
      s13_valid <= s12_valid;
    end
  end

  always_ff @(posedge clk) begin
    s12_process        <= s11_work.process;
    s12_tag.channel    <= s11_tag.channel;
    s12_tag.epoch      <= s11_tag.epoch;
    s12_tag.frame      <= s11_tag.frame;
    s12_tag.stamp      <= s11_tag.stamp;
    s12_tag.tracking   <= s11_tag.tracking;
    s12_tag.word_shift <= s11_tag.word_shift;
    s12_tag.nco_word   <= s11_tag.nco_word;
    s12_oscillator     <= s11_oscillator_next;
    s12_ctx            <= s11_ctx_next;
    s12_soft           <= s11_soft;
    s12_loss_of_lock   <= s11_loss_of_lock;
    s13_channel        <= s12_tag.channel;
  end

  // Register the symbol at the output
  assign loop_offset = s12_oscillator.freq >>> s12_tag.word_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbols.valid <= 1'b0;
    end else begin
      symbols.valid <= s12_valid && s12_process && s12_tag.tracking;
    end
  end

  always_ff @(posedge clk) begin
    if (s12_valid && s12_process) begin
      symbols.symbol.channel    <= s12_tag.channel;
      symbols.symbol.epoch      <= s12_tag.epoch;
      symbols.symbol.soft_value <= s12_soft;
      symbols.symbol.frame      <= s12_tag.frame;
      symbols.symbol.stamp      <= s12_tag.stamp;
      symbols.symbol.loop_word  <= s12_tag.nco_word + loop_offset;
      symbols.symbol.esn0       <= s12_esn0;
      symbols.symbol.locked     <= s12_ctx.locked;
    end
  end

  assign event_push  = s12_valid && s12_loss_of_lock;
  assign event_entry = '{channel: s12_tag.channel, epoch: s12_tag.epoch, frame: s12_tag.frame};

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

// Carrier and timing tracking

module wr_trk
  import wr_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          wr_tap_if.sink      taps,
          wr_symbol_if.source symbols,
          wr_event_if.source  events
);

  // Symbol timing
  localparam int unsigned TENTATIVE_OFFSET = 15;
  localparam int unsigned NOMINAL_LAST = TAP_SAMPLES_PER_SYMBOL - 1;

  // Normalised values: a symbol at the mean amplitude reads 256
  localparam int unsigned NORM_BITS = 8;
  localparam int unsigned NORM_W = 12;
  localparam int unsigned SOFT_SHIFT = NORM_BITS - 2;

  // Averages, lock window and slip threshold
  localparam int unsigned AMP_SHIFT = 4;
  localparam int unsigned MOMENT_SHIFT_MAX = 10;
  localparam int unsigned MOMENT_COUNT_W = 10;
  localparam int unsigned LOCK_WINDOW = 32;
  localparam int unsigned TIMING_SHIFT = 4;

  // Word widths
  localparam int unsigned ROTATED_W = TAP_W + 1;
  localparam int unsigned PROMPT_W = 22;
  localparam int unsigned EDGE_W = 20;
  localparam int unsigned AMP_W = 22;
  localparam int unsigned AMP_EXP_W = 5;
  localparam int unsigned ERROR_W = NORM_W + 1;
  localparam int unsigned TIMING_ACC_W = 22;
  localparam int unsigned LOCK_W = 18;
  // The rounding of an averaging step depends on the moment's own low bits, so it does not
  // average out. Keep 8 more fraction bits in the first moment than its longest step.
  localparam int unsigned MU_FRACTION = 18;
  localparam int unsigned M2_FRACTION = 12;
  localparam int unsigned ROOT_FRACTION = 8;
  localparam int unsigned MU_W = NORM_W + MU_FRACTION;
  localparam int unsigned M2_W = 2 * NORM_W - 1 + M2_FRACTION;
  localparam int unsigned MU_ROOT_SHIFT = MU_FRACTION - ROOT_FRACTION;
  localparam int unsigned M2_ALIGN = 2 * ROOT_FRACTION - M2_FRACTION;
  localparam int unsigned MU_ROOT_W = MU_W - MU_ROOT_SHIFT;
  localparam int unsigned MU_SQUARE_W = 2 * (MU_ROOT_W + 1);
  localparam int unsigned VARIANCE_W = M2_W + M2_ALIGN + 1;
  localparam int unsigned VARIANCE_EXP_W = 6;
  localparam int unsigned ESN0_PRODUCT_W = MU_SQUARE_W + 17;
  localparam int unsigned MOMENT_HOLDOFF = 48;

  // The DDC's halfbands smooth every transition, so a symbol loses about 4.5/256 of the mean
  // amplitude for each transition beside it. The moments add that back to each symbol, with
  // one fraction bit, so the loss counts neither as noise nor against the signal.
  localparam int unsigned EDGE_LOSS = 9;
  localparam int unsigned MOMENT_VALUE_W = NORM_W + 2;
  localparam int unsigned COUNT_W = 5;

  // Slot tag
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [EPOCH_W-1:0]   epoch;
    logic [FRAME_W-1:0]   frame;
    logic [STAMP_W-1:0]   stamp;
    logic                 tracking;
    logic [2:0]           word_shift;
    logic [3:0]           loop_kp;
    logic [3:0]           loop_ki;
    logic [3:0]           timing_gain;
    logic [3:0]           lock_windows;
    logic [NCO_W-1:0]     nco_word;
  } tag_t;

  // Loop oscillator, one word per channel
  typedef struct packed {
    logic [NCO_W-1:0]        phase;
    logic signed [NCO_W-1:0] freq;
  } oscillator_t;

  // Symbol state, one word per channel
  typedef struct packed {
    logic [3:0]                     sample_index;
    logic [COUNT_W-1:0]             count;
    logic [COUNT_W-1:0]             last;
    logic signed [PROMPT_W-1:0]     prompt_i;
    logic signed [PROMPT_W-1:0]     prompt_q;
    logic signed [EDGE_W-1:0]       early;
    logic signed [EDGE_W-1:0]       late;
    logic signed [EDGE_W-1:0]       boundary;
    logic                           boundary_valid;
    logic                           decision_valid;
    logic                           decision;
    logic                           partial;
    logic                           amp_valid;
    logic [AMP_W-1:0]               amp;
    logic signed [TIMING_ACC_W-1:0] timing_acc;
    logic [4:0]                     lock_count;
    logic signed [LOCK_W-1:0]       lock_sum;
    logic [LOCK_W-1:0]              mag_sum;
    logic [3:0]                     fail_count;
    logic                           locked;
    logic                           lol_sent;
  } symbol_ctx_t;

  // Es/N0 moments, one word per channel
  typedef struct packed {
    logic                      valid;
    logic [MOMENT_COUNT_W-1:0] count;
    logic [MU_W-1:0]           mu;
    logic [M2_W-1:0]           m2;
    logic [NORM_W-1:0]         held_abs;
    logic                      held_lead;
  } moments_t;

  // Values formed at the sample, used at the symbol
  typedef struct packed {
    logic                       process;
    logic signed [PROMPT_W-1:0] prompt_i;
    logic signed [PROMPT_W-1:0] prompt_q;
    logic [AMP_W-1:0]           abs_i;
    logic [AMP_W-1:0]           magnitude;
    logic                       boundary_valid;
    logic signed [EDGE_W-1:0]   boundary;
  } work_t;

  // The same, past the normalisation
  typedef struct packed {
    logic             process;
    logic             negative;
    logic [AMP_W-1:0] abs_i;
    logic [AMP_W-1:0] magnitude;
    logic             boundary_valid;
  } late_work_t;

  // Tag fields that reach the outputs
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [EPOCH_W-1:0]   epoch;
    logic [FRAME_W-1:0]   frame;
    logic [STAMP_W-1:0]   stamp;
    logic                 tracking;
    logic [2:0]           word_shift;
    logic [NCO_W-1:0]     nco_word;
  } out_tag_t;

  localparam int unsigned OSCILLATOR_W = $bits(oscillator_t);
  localparam int unsigned SYMBOL_CTX_W = $bits(symbol_ctx_t);
  localparam int unsigned MOMENTS_W = $bits(moments_t);
  localparam int unsigned EVENT_COUNT_W = $clog2(NUM_CHANNELS + 1);

  // Queued event
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [EPOCH_W-1:0]   epoch;
    logic [FRAME_W-1:0]   frame;
  } event_entry_t;

  // Es/N0 moment step
  typedef enum logic [1:0] {
    MOMENT_NONE   = 2'd0,
    MOMENT_HOLD   = 2'd1,
    MOMENT_START  = 2'd2,
    MOMENT_UPDATE = 2'd3
  } moment_action_e;

  // Per-channel flags
  logic           [  NUM_CHANNELS-1:0] armed;
  logic           [  NUM_CHANNELS-1:0] fresh;
  logic           [  NUM_CHANNELS-1:0] retime;

  // Input decode
  logic                                tap_lane_state;
  logic                                tap_first_timing;
  logic                                tap_first_track;
  logic                                tap_armed;
  logic                                tap_accept;

  // Stages 1 to 4: derotation
  logic                                s1_valid;
  logic                                s1_fresh;
  logic                                s1_retime;
  logic           [               3:0] s1_timing_offset;
  tag_t                                s1_tag;
  logic signed    [         TAP_W-1:0] s1_sample_i;
  logic signed    [         TAP_W-1:0] s1_sample_q;
  oscillator_t                         oscillator_read;
  oscillator_t                         s1_oscillator;

  logic                                s2_valid;
  logic                                s2_fresh;
  logic                                s2_retime;
  logic           [               3:0] s2_timing_offset;
  tag_t                                s2_tag;
  oscillator_t                         s2_oscillator;

  logic                                s3_valid;
  logic                                s3_fresh;
  logic                                s3_retime;
  logic           [               3:0] s3_timing_offset;
  tag_t                                s3_tag;
  oscillator_t                         s3_oscillator;

  logic                                s4_valid;
  tag_t                                s4_tag;
  oscillator_t                         s4_oscillator;
  logic signed    [     ROTATED_W-1:0] rotated_i;
  logic signed    [     ROTATED_W-1:0] rotated_q;
  symbol_ctx_t                         symbol_read;
  moments_t                            moments_read;
  symbol_ctx_t                         s3_ctx;
  moments_t                            s3_moments;
  symbol_ctx_t                         s4_symbol;
  moments_t                            s4_moments_read;

  // Stage 4 accumulation
  symbol_ctx_t                         s4_ctx;
  moments_t                            s4_moments;
  work_t                               s4_work;
  logic           [         AMP_W-1:0] s4_amp_use;
  logic                                s4_dump;
  logic                                s4_boundary_done;
  logic signed    [      PROMPT_W-1:0] s4_prompt_i;
  logic signed    [      PROMPT_W-1:0] s4_prompt_q;
  logic           [         AMP_W-1:0] s4_abs_i;
  logic           [         AMP_W-1:0] s4_abs_q;

  // Stages 5 to 9: normalisation and Es/N0
  logic                                s5_valid;
  tag_t                                s5_tag;
  oscillator_t                         s5_oscillator;
  symbol_ctx_t                         s5_ctx;
  moments_t                            s5_moments;
  work_t                               s5_work;
  logic           [         AMP_W-1:0] s5_amp_use;

  logic                                s6_valid;
  tag_t                                s6_tag;
  oscillator_t                         s6_oscillator;
  symbol_ctx_t                         s6_ctx;
  moments_t                            s6_moments;
  work_t                               s6_work;
  logic           [              15:0] amp_mantissa;
  logic           [     AMP_EXP_W-1:0] amp_exponent;
  logic           [              15:0] variance_mantissa;
  logic           [VARIANCE_EXP_W-1:0] variance_exponent;

  logic                                s7_valid;
  tag_t                                s7_tag;
  oscillator_t                         s7_oscillator;
  symbol_ctx_t                         s7_ctx;
  moments_t                            s7_moments;
  late_work_t                          s7_work;
  logic signed    [   MU_SQUARE_W-1:0] mu_square;
  logic signed    [    VARIANCE_W-1:0] s7_variance;

  logic                                s8_valid;
  tag_t                                s8_tag;
  oscillator_t                         s8_oscillator;
  symbol_ctx_t                         s8_ctx;
  moments_t                            s8_moments;
  late_work_t                          s8_work;
  logic signed    [   MU_SQUARE_W-1:0] s8_mu_square;
  logic                                s8_no_variance;
  logic signed    [        NORM_W-1:0] norm_i;
  logic signed    [        NORM_W-1:0] norm_q;
  logic signed    [        NORM_W-1:0] norm_boundary;

  logic                                s9_valid;
  tag_t                                s9_tag;
  oscillator_t                         s9_oscillator;
  symbol_ctx_t                         s9_ctx;
  moments_t                            s9_moments;
  late_work_t                          s9_work;
  logic                                s9_no_variance;
  logic           [VARIANCE_EXP_W-1:0] s9_variance_exponent;
  logic                                s10_no_variance;
  logic           [VARIANCE_EXP_W-1:0] s10_variance_exponent;
  logic                                s10_moments_valid;
  logic signed    [        NORM_W-1:0] s9_norm_i;
  logic signed    [        NORM_W-1:0] s9_norm_q;
  logic signed    [        NORM_W-1:0] s9_norm_boundary;
  logic signed    [ESN0_PRODUCT_W-1:0] esn0_product;

  // Stage 9 symbol step
  oscillator_t                         s9_oscillator_next;
  symbol_ctx_t                         s9_ctx_next;
  logic                                s9_negative;
  logic signed    [       ERROR_W-1:0] carrier_error;
  logic signed    [       ERROR_W-1:0] timing_error;
  logic           [         NCO_W-1:0] phase_step;
  logic signed    [           NCO_W:0] freq_sum;
  logic signed    [  TIMING_ACC_W-1:0] timing_sum;
  logic signed    [  TIMING_ACC_W-1:0] timing_threshold;
  logic           [        NORM_W-1:0] abs_norm_i;
  logic           [        NORM_W-1:0] abs_norm_q;
  logic signed    [        NORM_W-1:0] soft_full;
  logic           [        SOFT_W-1:0] s9_soft;
  logic                                s9_lock_good;
  logic           [               3:0] s9_fail_next;
  logic                                s9_loss_of_lock;
  logic           [          MU_W-1:0] s9_mu_next;
  logic           [MOMENT_COUNT_W-1:0] s9_count_next;
  logic           [               3:0] s9_moment_shift;
  logic                                s9_trail;
  logic           [MOMENT_VALUE_W-1:0] s9_moment_value;
  moment_action_e                      s9_moment_action;
  moment_action_e                      s10_moment_action;
  moment_action_e                      s11_moment_action;
  logic signed    [          MU_W+1:0] moment_half;
  logic signed    [          M2_W+9:0] moment_half_late;
  logic           [               3:0] s10_moment_shift;
  logic           [               3:0] s11_moment_shift;

  // Stages 10 and 11: write-back and output
  logic                                s10_valid;
  logic                                s10_process;
  out_tag_t                            s10_tag;
  oscillator_t                         s10_oscillator;
  symbol_ctx_t                         s10_ctx;
  logic           [        SOFT_W-1:0] s10_soft;
  logic           [        ESN0_W-1:0] s10_esn0;
  logic                                s10_loss_of_lock;
  moments_t                            s10_moments;
  logic                                s11_valid;
  logic           [     CHANNEL_W-1:0] s11_channel;
  moments_t                            s11_moments;
  logic signed    [2*MOMENT_VALUE_W+1:0] re_square;
  moments_t                            s11_moments_next;
  logic           [          M2_W+8:0] re_square_scaled;

  logic signed    [         NCO_W-1:0] loop_offset;
  event_entry_t                        event_entry;
  event_entry_t                        event_head;
  logic                                event_push;
  // verilator lint_off UNUSEDSIGNAL
  // The event queue cannot fill, which the checker asserts, and the write ports never read.
  logic                                event_ready;
  logic           [ EVENT_COUNT_W-1:0] event_count;
  logic           [  OSCILLATOR_W-1:0] oscillator_unused;
  logic           [  SYMBOL_CTX_W-1:0] symbol_unused;
  logic           [     MOMENTS_W-1:0] moments_unused;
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
      .b_en   (s10_valid),
      .b_we   (1'b1),
      .b_addr (s10_tag.channel),
      .b_wdata(s10_oscillator),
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
      .b_en   (s10_valid),
      .b_we   (1'b1),
      .b_addr (s10_tag.channel),
      .b_wdata(s10_ctx),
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
      .b_en   (s11_valid),
      .b_we   (1'b1),
      .b_addr (s11_channel),
      .b_wdata(s11_moments_next),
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
  always_comb begin
    s4_ctx = s4_symbol;
    s4_moments = s4_moments_read;

    s4_prompt_i = s4_ctx.prompt_i + PROMPT_W'(rotated_i);
    s4_prompt_q = s4_ctx.prompt_q + PROMPT_W'(rotated_q);
    s4_dump = (s4_ctx.count == s4_ctx.last);
    s4_boundary_done = (s4_ctx.count == COUNT_W'(2));
    s4_abs_i = AMP_W'(s4_prompt_i < 0 ? -s4_prompt_i : s4_prompt_i);
    s4_abs_q = AMP_W'(s4_prompt_q < 0 ? -s4_prompt_q : s4_prompt_q);

    s4_work.process = s4_dump && !s4_ctx.partial;
    s4_work.prompt_i = s4_prompt_i;
    s4_work.prompt_q = s4_prompt_q;
    s4_work.abs_i = s4_abs_i;
    s4_work.magnitude      = (s4_abs_i > s4_abs_q) ? s4_abs_i + (s4_abs_q >> 1) :
        s4_abs_q + (s4_abs_i >> 1);
    s4_amp_use = s4_ctx.amp_valid ? s4_ctx.amp : s4_work.magnitude;
    s4_work.boundary_valid = s4_ctx.boundary_valid;
    s4_work.boundary = s4_ctx.boundary;

    // Sum the symbol's last two samples (early) and the next symbol's first two (late)
    if (s4_ctx.count == s4_ctx.last - 1'b1) begin
      s4_ctx.early = EDGE_W'(rotated_i);
    end else if (s4_dump) begin
      s4_ctx.early = s4_ctx.early + EDGE_W'(rotated_i);
    end
    if (s4_ctx.count == '0) begin
      s4_ctx.late = EDGE_W'(rotated_i);
    end else if (s4_ctx.count == COUNT_W'(1)) begin
      s4_ctx.late = s4_ctx.late + EDGE_W'(rotated_i);
    end

    // Add them one sample later, which keeps a second adder out of this stage
    if (s4_boundary_done) begin
      s4_ctx.boundary       = s4_ctx.early + s4_ctx.late;
      s4_ctx.boundary_valid = 1'b1;
    end else if (s4_work.process) begin
      s4_ctx.boundary_valid = 1'b0;
    end

    if (s4_dump) begin
      s4_ctx.prompt_i = '0;
      s4_ctx.prompt_q = '0;
      s4_ctx.partial  = 1'b0;
      s4_ctx.count    = '0;
    end else begin
      s4_ctx.prompt_i = s4_prompt_i;
      s4_ctx.prompt_q = s4_prompt_q;
      s4_ctx.count    = s4_ctx.count + 1'b1;
    end
    s4_ctx.sample_index = s4_ctx.sample_index + 1'b1;
  end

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
    s5_ctx                 <= s4_ctx;
    s5_moments             <= s4_moments;
    s5_work                <= s4_work;
    s5_amp_use             <= s4_amp_use;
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
    s7_work.negative       <= s6_work.prompt_i < 0;
    s7_work.abs_i          <= s6_work.abs_i;
    s7_work.magnitude      <= s6_work.magnitude;
    s7_work.boundary_valid <= s6_work.boundary_valid;
    s8_tag                 <= s7_tag;
    s8_oscillator          <= s7_oscillator;
    s8_ctx                 <= s7_ctx;
    s8_moments             <= s7_moments;
    s8_work                <= s7_work;
    // Scale the squared mean by 33/32, which undoes the noise of the amplitude average. That
    // noise adds 1/31 of the symbol noise to the variance of every normalised value.
    s8_mu_square           <= mu_square + (mu_square >>> 5);
    s8_no_variance         <= (s7_variance <= 0);
    s9_tag                 <= s8_tag;
    s9_oscillator          <= s8_oscillator;
    s9_ctx                 <= s8_ctx;
    s9_moments             <= s8_moments;
    s9_work                <= s8_work;
    s9_no_variance         <= s8_no_variance;
    s9_variance_exponent   <= variance_exponent;
    s9_norm_i              <= norm_i;
    s9_norm_q              <= norm_q;
    s9_norm_boundary       <= norm_boundary;
  end

  // Stage 5: reciprocals of the amplitude and of the second moment
  wr_trk_recip #(
      .VALUE_W   (AMP_W),
      .EXPONENT_W(AMP_EXP_W)
  ) u_amp_recip (
      .clk     (clk),
      .value   (s5_amp_use),
      .mantissa(amp_mantissa),
      .exponent(amp_exponent)
  );

  // Stages 5 to 7: variance of the moment value, both terms with 16 fraction bits
  wr_mult #(
      .A_W(MU_ROOT_W + 1),
      .B_W(MU_ROOT_W + 1)
  ) u_mu_square (
      .clk    (clk),
      .a      ($signed({1'b0, s5_moments.mu[MU_W-1:MU_ROOT_SHIFT]})),
      .b      ($signed({1'b0, s5_moments.mu[MU_W-1:MU_ROOT_SHIFT]})),
      .product(mu_square)
  );

  assign s7_variance = (VARIANCE_W'(s7_moments.m2) << M2_ALIGN) - VARIANCE_W'(mu_square);

  wr_trk_recip #(
      .VALUE_W   (VARIANCE_W - 1),
      .EXPONENT_W(VARIANCE_EXP_W)
  ) u_variance_recip (
      .clk     (clk),
      .value   (s7_variance[VARIANCE_W-2:0]),
      .mantissa(variance_mantissa),
      .exponent(variance_exponent)
  );

  // Stages 6 to 8: normalise the prompt and the boundary sum
  wr_trk_scale #(
      .VALUE_W   (PROMPT_W),
      .EXPONENT_W(AMP_EXP_W),
      .SHIFT     (15 - NORM_BITS),
      .OUT_W     (NORM_W)
  ) u_scale_i (
      .clk     (clk),
      .value   (s6_work.prompt_i),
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
      .value   (s6_work.prompt_q),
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
      .value   (s6_work.boundary),
      .mantissa(amp_mantissa),
      .exponent(amp_exponent),
      .scaled  (norm_boundary)
  );

  // Stages 8 to 10: Es/N0 = mean |Re|^2 / (2 x variance) as an 8.8 ratio
  wr_mult #(
      .A_W(17),
      .B_W(MU_SQUARE_W)
  ) u_esn0_mult (
      .clk    (clk),
      .a      ($signed({1'b0, variance_mantissa})),
      .b      (s8_mu_square),
      .product(esn0_product)
  );

  always_comb begin
    logic signed [ESN0_PRODUCT_W-1:0] esn0_shifted;
    esn0_shifted = esn0_product >>> (7'(s10_variance_exponent) + 7'd8);
    if (!s10_moments_valid) begin
      s10_esn0 = '0;
    end else if (s10_no_variance || (esn0_shifted > $signed(ESN0_PRODUCT_W'(16'hffff)))) begin
      s10_esn0 = 16'hffff;
    end else begin
      s10_esn0 = ESN0_W'(esn0_shifted);
    end
  end

  // Stage 9: loop filter, timing slip, amplitude, lock detector and soft symbol
  assign s9_negative = s9_work.negative;
  assign carrier_error = s9_negative ? -ERROR_W'(s9_norm_q) : ERROR_W'(s9_norm_q);
  assign timing_error = s9_ctx.decision ? -ERROR_W'(s9_norm_boundary) : ERROR_W'(s9_norm_boundary);
  assign phase_step = NCO_W'((37'(carrier_error) <<< 24) >>> s9_tag.loop_kp);
  assign freq_sum = (NCO_W + 1)'(s9_oscillator.freq) +
      (NCO_W + 1)'((33'(carrier_error) <<< 20) >>> s9_tag.loop_ki);
  assign timing_sum = s9_ctx.timing_acc + TIMING_ACC_W'(timing_error);
  assign timing_threshold = TIMING_ACC_W'(1) << (5'(s9_tag.timing_gain) + 5'(TIMING_SHIFT));
  assign abs_norm_i = NORM_W'(s9_norm_i < 0 ? -s9_norm_i : s9_norm_i);
  assign abs_norm_q = NORM_W'(s9_norm_q < 0 ? -s9_norm_q : s9_norm_q);
  assign soft_full = s9_norm_i >>> SOFT_SHIFT;

  assign moment_half = (MU_W + 2)'(1) << (s9_moment_shift - 1'b1);

  // Weigh the previous symbol, now that the transitions on both sides of it are known
  assign s9_trail = s9_ctx.decision_valid && (s9_negative != s9_ctx.decision);
  assign s9_moment_value = {1'b0, s9_moments.held_abs, 1'b0} +
      MOMENT_VALUE_W'(EDGE_LOSS * (32'(s9_moments.held_lead) + 32'(s9_trail)));

  // Weigh a symbol's moments by about 1 / (count + 1), and by no less than 1/1,024
  always_comb begin
    logic [MOMENT_COUNT_W:0] count_plus;
    count_plus = {1'b0, s9_moments.count} + 1'b1;
    s9_moment_shift = '0;
    for (int bit_index = 1; bit_index <= MOMENT_SHIFT_MAX; bit_index++) begin
      if (count_plus[bit_index]) begin
        s9_moment_shift = 4'(bit_index);
      end
    end
  end

  always_comb begin
    s9_ctx_next              = s9_ctx;
    s9_oscillator_next       = s9_oscillator;
    s9_oscillator_next.phase = s9_oscillator.phase + s9_oscillator.freq;
    s9_lock_good             = 1'b0;
    s9_fail_next             = s9_ctx.fail_count;
    s9_loss_of_lock          = 1'b0;
    s9_mu_next               = s9_moments.mu;
    s9_count_next            = s9_moments.count;
    s9_moment_action         = MOMENT_NONE;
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
      if (s9_tag.tracking && s9_ctx.decision_valid && s9_work.boundary_valid &&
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

      // Amplitude and first moment
      if (s9_ctx.amp_valid) begin
        s9_ctx_next.amp = s9_ctx.amp +
            AMP_W'(($signed({1'b0, s9_work.abs_i}) - $signed({1'b0, s9_ctx.amp})) >>> AMP_SHIFT);
      end else begin
        s9_ctx_next.amp = s9_work.magnitude;
      end
      s9_ctx_next.amp_valid = 1'b1;
      // Start the moments once the amplitude average has settled, then average with rounding
      if (s9_moments.valid) begin
        s9_moment_action = MOMENT_UPDATE;
        s9_mu_next = s9_moments.mu +
            MU_W'(($signed({1'b0, MU_W'(s9_moment_value) << (MU_FRACTION - 1)}) -
                   $signed({1'b0, s9_moments.mu}) + moment_half) >>> s9_moment_shift);
        s9_count_next = (s9_moments.count == '1) ? s9_moments.count : s9_moments.count + 1'b1;
      end else if (s9_moments.count < MOMENT_COUNT_W'(MOMENT_HOLDOFF)) begin
        s9_moment_action = MOMENT_HOLD;
        s9_count_next    = s9_moments.count + 1'b1;
      end else begin
        s9_moment_action = MOMENT_START;
        s9_mu_next       = MU_W'(s9_moment_value) << (MU_FRACTION - 1);
        s9_count_next    = MOMENT_COUNT_W'(1);
      end

      // Lock detector
      s9_ctx_next.lock_sum = s9_ctx.lock_sum + LOCK_W'(abs_norm_i) - LOCK_W'(abs_norm_q);
      s9_ctx_next.mag_sum = s9_ctx.mag_sum + LOCK_W'(abs_norm_i) + LOCK_W'(abs_norm_q);
      s9_ctx_next.lock_count = s9_ctx.lock_count + 1'b1;
      if (s9_ctx.lock_count == 5'(LOCK_WINDOW - 1)) begin
        s9_lock_good = ((LOCK_W + 2)'(s9_ctx_next.lock_sum) <<< 2) >
            $signed({2'b00, s9_ctx_next.mag_sum});
        s9_ctx_next.locked = s9_lock_good;
        if (s9_tag.tracking) begin
          s9_fail_next = s9_lock_good ? '0 :
              ((s9_ctx.fail_count == 4'd15) ? 4'd15 : s9_ctx.fail_count + 1'b1);
          s9_ctx_next.fail_count = s9_fail_next;
          if (!s9_lock_good && (s9_tag.lock_windows != '0) &&
              (s9_fail_next >= s9_tag.lock_windows) && !s9_ctx.lol_sent) begin
            s9_loss_of_lock      = 1'b1;
            s9_ctx_next.lol_sent = 1'b1;
          end
        end
        s9_ctx_next.lock_count = '0;
        s9_ctx_next.lock_sum   = '0;
        s9_ctx_next.mag_sum    = '0;
      end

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
    s10_process           <= s9_work.process;
    s10_tag.channel       <= s9_tag.channel;
    s10_tag.epoch         <= s9_tag.epoch;
    s10_tag.frame         <= s9_tag.frame;
    s10_tag.stamp         <= s9_tag.stamp;
    s10_tag.tracking      <= s9_tag.tracking;
    s10_tag.word_shift    <= s9_tag.word_shift;
    s10_tag.nco_word      <= s9_tag.nco_word;
    s10_oscillator        <= s9_oscillator_next;
    s10_ctx               <= s9_ctx_next;
    s10_soft              <= s9_soft;
    s10_no_variance       <= s9_no_variance;
    s10_variance_exponent <= s9_variance_exponent;
    s10_moments_valid     <= s9_moments.valid;
    s10_loss_of_lock      <= s9_loss_of_lock;
    s10_moments           <= s9_moments;
    s10_moments.mu        <= s9_mu_next;
    s10_moments.count     <= s9_count_next;
    if (s9_work.process) begin
      s10_moments.held_abs  <= abs_norm_i;
      s10_moments.held_lead <= s9_trail;
    end
    s10_moment_shift      <= s9_moment_shift;
    s10_moment_action     <= s9_moment_action;
    s11_channel           <= s10_tag.channel;
    s11_moments           <= s10_moments;
    s11_moment_shift      <= s10_moment_shift;
    s11_moment_action     <= s10_moment_action;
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

  // Stage 11: square the moment value and write the second moment
  wr_mult #(
      .A_W(MOMENT_VALUE_W + 1),
      .B_W(MOMENT_VALUE_W + 1)
  ) u_re_square (
      .clk    (clk),
      .a      ($signed({1'b0, s9_moment_value})),
      .b      ($signed({1'b0, s9_moment_value})),
      .product(re_square)
  );

  assign re_square_scaled = (M2_W + 9)'($unsigned(re_square)) << (M2_FRACTION - 2);
  assign moment_half_late = (M2_W + 10)'(1) << (s11_moment_shift - 1'b1);

  always_comb begin
    s11_moments_next = s11_moments;
    case (s11_moment_action)
      MOMENT_UPDATE: begin
        s11_moments_next.m2 = s11_moments.m2 +
            M2_W'(($signed({1'b0, re_square_scaled}) - $signed({10'b0, s11_moments.m2}) +
                   $signed(moment_half_late)) >>> s11_moment_shift);
      end
      MOMENT_START: begin
        s11_moments_next.valid = 1'b1;
        s11_moments_next.m2    = M2_W'(re_square_scaled);
      end
      default: ;
    endcase
  end

endmodule

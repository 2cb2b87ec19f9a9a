// Tracker sample stages

module wr_trk_sample
  import wr_pkg::*;
  import wr_trk_pkg::*;
(
    input  logic                         clk,
    input  logic                         tap_read,
    input  logic        [ CHANNEL_W-1:0] tap_channel,
    input  logic                         s1_fresh,
    input  logic                         s1_retime,
    input  logic        [           3:0] s1_timing_offset,
    input  logic signed [     TAP_W-1:0] s1_sample_i,
    input  logic signed [     TAP_W-1:0] s1_sample_q,
    input  logic                         s2_valid,
    input  logic        [ CHANNEL_W-1:0] s2_channel,
    input  logic        [    GAIN_W-1:0] s3_sample_gain,
    input  logic                         s10_write,
    input  logic        [ CHANNEL_W-1:0] s10_channel,
    input  oscillator_t                  s10_oscillator,
    input  symbol_ctx_t                  s10_ctx,
    input  logic                         s11_write,
    input  logic        [ CHANNEL_W-1:0] s11_channel,
    input  moments_t                     s11_moments,
    output logic        [           9:0] s1_phase_index,
    output logic                         s3_fresh,
    output logic                         s3_retime,
    output oscillator_t                  s4_oscillator,
    output symbol_ctx_t                  s4_symbol,
    output moments_t                     s4_moments,
    output logic signed [ ROTATED_W-1:0] s4_rotated_q,
    output symbol_ctx_t                  s4_ctx,
    output work_t                        s4_work,
    output logic        [     AMP_W-1:0] s4_amp_use
);

  oscillator_t              oscillator_read;
  oscillator_t              s1_oscillator;
  logic                     s2_fresh;
  logic                     s2_retime;
  logic        [       3:0] s2_timing_offset;
  oscillator_t              s2_oscillator;
  logic        [       3:0] s3_timing_offset;
  oscillator_t              s3_oscillator;
  symbol_ctx_t              symbol_read;
  moments_t                 moments_read;
  symbol_ctx_t              s3_ctx;
  moments_t                 s3_moments;
  logic signed [ROTATED_W-1:0] rotated_i;
  // verilator lint_off UNUSEDSIGNAL
  // The write ports never read.
  oscillator_t              oscillator_unused;
  symbol_ctx_t              symbol_unused;
  moments_t                 moments_unused;
  // verilator lint_on UNUSEDSIGNAL

  wr_ram_2p #(
      .WIDTH(OSCILLATOR_W),
      .DEPTH(NUM_CHANNELS)
  ) u_oscillator_ram (
      .clk    (clk),
      .a_en   (tap_read),
      .a_we   (1'b0),
      .a_addr (tap_channel),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata(oscillator_read),
      .b_en   (s10_write),
      .b_we   (1'b1),
      .b_addr (s10_channel),
      .b_wdata(s10_oscillator),
      .b_wmask('1),
      .b_rdata(oscillator_unused)
  );

  // Stages 2 to 4: derotate, starting a fresh channel at phase and frequency zero
  assign s1_oscillator  = s1_fresh ? '0 : oscillator_read;
  assign s1_phase_index = s1_oscillator.phase[NCO_W-1:NCO_W-10];

  wr_trk_rotator #(
      .OUT_W(ROTATED_W)
  ) u_rotator (
      .clk        (clk),
      .phase_index(s1_phase_index),
      .sample_i   (s1_sample_i),
      .sample_q   (s1_sample_q),
      .rotated_i  (rotated_i),
      .rotated_q  (s4_rotated_q)
  );

  always_ff @(posedge clk) begin
    s2_fresh         <= s1_fresh;
    s2_retime        <= s1_retime;
    s2_timing_offset <= s1_timing_offset;
    s2_oscillator    <= s1_oscillator;
    s3_fresh         <= s2_fresh;
    s3_retime        <= s2_retime;
    s3_timing_offset <= s2_timing_offset;
    s3_oscillator    <= s2_oscillator;
    s4_oscillator    <= s3_oscillator;
    s4_symbol        <= s3_ctx;
    s4_moments       <= s3_moments;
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
      .a_addr (s2_channel),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata(symbol_read),
      .b_en   (s10_write),
      .b_we   (1'b1),
      .b_addr (s10_channel),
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
      .a_addr (s2_channel),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata(moments_read),
      .b_en   (s11_write),
      .b_we   (1'b1),
      .b_addr (s11_channel),
      .b_wdata(s11_moments),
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
      s3_ctx.gain  = s3_sample_gain;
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
      .rotated_q (s4_rotated_q),
      .s4_symbol (s4_symbol),
      .s4_ctx    (s4_ctx),
      .s4_work   (s4_work),
      .s4_amp_use(s4_amp_use)
  );

endmodule

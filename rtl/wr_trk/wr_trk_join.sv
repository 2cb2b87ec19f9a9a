// Lane combination at a symbol end

module wr_trk_join
  import wr_pkg::*;
  import wr_trk_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         tap_read,
    input  logic        [ CHANNEL_W-1:0] tap_channel,
    input  logic                         s4_combined,
    input  logic                         s4_antenna_b,
    input  logic                         s4_amp_valid,
    input  logic                         s4_amp_combined,
    input  logic                         s4_rotated,
    input  logic        [   COUNT_W-1:0] s4_count,
    input  symbol_ctx_t                  s4_ctx,
    input  logic        [     AMP_W-1:0] s4_amp_use,
    input  logic                         s4_process,
    input  logic signed [  PROMPT_W-1:0] s4_prompt0_i,
    input  logic signed [  PROMPT_W-1:0] s4_prompt0_q,
    input  logic signed [    EDGE_W-1:0] s4_boundary0_i,
    input  logic        [     AMP_W-1:0] s4_magnitude,
    input  logic                         s4_absent,
    input  logic signed [  PROMPT_W-1:0] s4_prompt1_i,
    input  logic signed [  PROMPT_W-1:0] s4_prompt1_q,
    input  logic signed [    EDGE_W-1:0] s4_boundary0_q,
    input  logic signed [    EDGE_W-1:0] s4_boundary1_i,
    input  logic signed [    EDGE_W-1:0] s4_boundary1_q,
    input  logic                         s6_valid,
    input  logic        [ CHANNEL_W-1:0] s6_channel,
    input  logic                         s6_combined,
    input  logic        [           2:0] s6_span,
    input  logic                         s6_frame,
    input  logic                         s6_process,
    input  logic signed [  PROMPT_W-1:0] s6_prompt0_i,
    input  logic signed [  PROMPT_W-1:0] s6_prompt0_q,
    input  logic signed [    EDGE_W-1:0] s6_boundary0_i,
    input  logic        [     AMP_W-1:0] s6_abs_i0,
    input  logic        [     AMP_W-1:0] s6_magnitude0,
    input  logic        [    GAIN_W-1:0] s6_gain0,
    input  logic signed [  PROMPT_W-1:0] s6_prompt1_i,
    input  logic signed [  PROMPT_W-1:0] s6_prompt1_q,
    input  logic        [    GAIN_W-1:0] s6_gain1,
    input  logic                         s8_write,
    input  logic        [ CHANNEL_W-1:0] s8_channel,
    input  logic        [    GAIN_W-1:0] s8_gain0,
    input  logic        [    GAIN_W-1:0] s8_gain1,
    output symbol_ctx_t                  s4_ctx_combined,
    output logic        [     AMP_W-1:0] s4_amp_use_combined,
    output logic signed [COMBINED_W-1:0] s6_value_i,
    output logic signed [COMBINED_W-1:0] s6_value_q,
    output logic signed [COMBINED_W-1:0] s6_value_boundary,
    output logic        [  OFFSET_W-1:0] s6_value_offset,
    output logic        [     AMP_W-1:0] s6_abs_i,
    output logic        [     AMP_W-1:0] s6_magnitude,
    output logic                         s9_rotate,
    output logic        [   ANGLE_W-1:0] s9_delta,
    output logic        [   SHARE_W-1:0] s10_b_share,
    output logic                         combine_push,
    output logic                         combine_ready,
    output logic                         cover_both_weighted,
    output logic                         cover_switch,
    output logic                         cover_absent,
    output logic                         cover_below_minimum
);

  localparam int unsigned RATIO_W = 17;
  localparam int unsigned RATIO_SHIFT = 14;
  localparam int unsigned SCALED_W = WEIGHT_W + 2;
  localparam int unsigned SCALED_PRODUCT_W = WEIGHT_W + RATIO_W;
  localparam logic signed [GAIN_W+1:0] STEP_LIMIT = 16;

  weights_t                        weights_read;
  weights_t                        s2_weights;
  // verilator lint_off UNUSEDSIGNAL
  // The weights leave the word at stage 2 for their scaling, and the rest of it travels on.
  weights_t                        s3_weights;
  weights_t                        s4_weights;
  // verilator lint_on UNUSEDSIGNAL
  logic           [    GAIN_W-1:0] word_gain       [2];
  logic           [    GAIN_W-1:0] state_gain      [2];
  logic           [           5:0] ratio_index     [2];
  logic           [          15:0] ratio           [2];
  logic           [          15:0] s2_ratio        [2];
  logic signed    [  WEIGHT_W-1:0] s2_weight       [4];
  logic signed    [SCALED_PRODUCT_W-1:0] s4_product[4];
  logic signed    [  SCALED_W-1:0] s4_scaled       [4];
  // verilator lint_off UNUSEDSIGNAL
  // The write port of the gain memory never reads.
  logic           [  2*GAIN_W-1:0] gain_unused;
  // verilator lint_on UNUSEDSIGNAL
  combine_tag_t                    combine_stage   [4:10];
  logic signed    [COMBINED_W-1:0] s6_sum_i;
  logic signed    [COMBINED_W-1:0] s6_sum_q;
  logic signed    [COMBINED_W-1:0] s6_sum_boundary;
  logic           [  OFFSET_W-1:0] s6_sum_offset;
  combine_entry_t                  combine_entry;

  // The prompt holds the weighted sum within +/-(2^21 - 1)
  function automatic logic signed [PROMPT_W-1:0] saturate_prompt(
      input logic signed [COMBINED_W+3:0] value);
    if (value > (COMBINED_W + 4)'((1 << (PROMPT_W - 1)) - 1)) begin
      saturate_prompt = PROMPT_W'((1 << (PROMPT_W - 1)) - 1);
    end else if (value < -(COMBINED_W + 4)'((1 << (PROMPT_W - 1)) - 1)) begin
      saturate_prompt = -PROMPT_W'((1 << (PROMPT_W - 1)) - 1);
    end else begin
      saturate_prompt = PROMPT_W'(value);
    end
  endfunction

  // Gains that each lane's state is in after a combined channel's last tap
  wr_ram_2p #(
      .WIDTH(2 * GAIN_W),
      .DEPTH(NUM_CHANNELS)
  ) u_gain_ram (
      .clk    (clk),
      .a_en   (tap_read),
      .a_we   (1'b0),
      .a_addr (tap_channel),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata({state_gain[0], state_gain[1]}),
      .b_en   (s8_write),
      .b_we   (1'b1),
      .b_addr (s8_channel),
      .b_wdata({s8_gain0, s8_gain1}),
      .b_wmask('1),
      .b_rdata(gain_unused)
  );

  // Stage 1: ratio of each lane's gain step since its weights, at most 16 steps
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic signed [GAIN_W+1:0] difference;
      difference = $signed({2'b00, state_gain[lane]}) - $signed({2'b00, word_gain[lane]});
      if (difference > STEP_LIMIT) begin
        difference = STEP_LIMIT;
      end else if (difference < -STEP_LIMIT) begin
        difference = -STEP_LIMIT;
      end
      ratio_index[lane] = 6'(STEP_LIMIT - difference);
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_ratio
    wr_trk_gain_rom u_ratio_rom (
        .index(ratio_index[lane]),
        .value(ratio[lane])
    );
  end

  always_ff @(posedge clk) begin
    s2_weights <= weights_read;
    s2_ratio   <= ratio;
    s3_weights <= s2_weights;
    s4_weights <= s3_weights;
  end

  // Stages 2 to 4: bring each weight to the gain of its lane's prompt
  assign s2_weight[0] = s2_weights.weight0_i;
  assign s2_weight[1] = s2_weights.weight0_q;
  assign s2_weight[2] = s2_weights.weight1_i;
  assign s2_weight[3] = s2_weights.weight1_q;

  for (genvar index = 0; index < 4; index++) begin : g_scale
    wr_mult #(
        .A_W(WEIGHT_W),
        .B_W(RATIO_W)
    ) u_mult (
        .clk    (clk),
        .a      (s2_weight[index]),
        .b      ($signed({1'b0, s2_ratio[index/2]})),
        .product(s4_product[index])
    );

    assign s4_scaled[index] = SCALED_W'(s4_product[index] >>> RATIO_SHIFT);
  end

  always_comb begin
    combine_stage[4].use_weights = s4_combined && s4_amp_valid && s4_process;
    combine_stage[4].weigh = combine_stage[4].use_weights && s4_weights.combining;
    combine_stage[4].absent = s4_combined && s4_absent;
    combine_stage[4].rotate = combine_stage[4].use_weights && s4_weights.rotate;
    combine_stage[4].delta = s4_weights.delta;
    if (s4_antenna_b) begin
      combine_stage[4].b_share = '1;
    end else if (combine_stage[4].use_weights && !s4_absent) begin
      combine_stage[4].b_share = s4_weights.b_share;
    end else begin
      combine_stage[4].b_share = '0;
    end
  end

  // A change between lane 0 alone and the weighted sum changes the scale, so the amplitude
  // restarts, from the combiner's S or on the way back from the symbol. A rotation of the loop
  // mixes two phases in the next boundary sum, so that sum is skipped.
  always_comb begin
    s4_ctx_combined = s4_ctx;
    s4_amp_use_combined = s4_amp_use;
    if (s4_count == COUNT_W'(2)) begin
      s4_ctx_combined.rotated = 1'b0;
      if (s4_combined && s4_rotated) begin
        s4_ctx_combined.boundary_valid = 1'b0;
      end
    end
    if (s4_combined && s4_process) begin
      s4_ctx_combined.amp_combined = combine_stage[4].weigh;
      s4_ctx_combined.rotated = combine_stage[4].rotate;
      if (combine_stage[4].weigh && !s4_amp_combined) begin
        s4_ctx_combined.amp = s4_weights.amplitude;
        s4_amp_use_combined = s4_weights.amplitude;
      end else if (!combine_stage[4].weigh && s4_amp_combined) begin
        s4_ctx_combined.amp_valid = 1'b0;
        s4_amp_use_combined = s4_magnitude;
      end
    end
  end

  // Stages 4 to 6: weigh the lanes
  wr_trk_weigh #(
      .FACTOR_W(SCALED_W)
  ) u_weigh (
      .clk           (clk),
      .rst_n         (rst_n),
      .s4_enable     (combine_stage[4].weigh),
      .s4_weight0_i  (s4_scaled[0]),
      .s4_weight0_q  (s4_scaled[1]),
      .s4_weight1_i  (s4_scaled[2]),
      .s4_weight1_q  (s4_scaled[3]),
      .s4_offset     (s4_weights.offset),
      .s4_absent     (s4_absent),
      .s4_prompt0_i  (s4_prompt0_i),
      .s4_prompt0_q  (s4_prompt0_q),
      .s4_prompt1_i  (s4_prompt1_i),
      .s4_prompt1_q  (s4_prompt1_q),
      .s4_boundary0_i(s4_boundary0_i),
      .s4_boundary0_q(s4_boundary0_q),
      .s4_boundary1_i(s4_boundary1_i),
      .s4_boundary1_q(s4_boundary1_q),
      .s6_sum_i      (s6_sum_i),
      .s6_sum_q      (s6_sum_q),
      .s6_boundary   (s6_sum_boundary),
      .s6_offset     (s6_sum_offset)
  );

  // Stage 6: normalise the weighted sums with their offset, and bring them to the prompt's
  // scale for the amplitude
  always_comb begin
    logic signed [COMBINED_W+3:0] shifted_i;
    logic signed [COMBINED_W+3:0] shifted_q;
    logic signed [PROMPT_W-1:0] prompt_i;
    logic signed [PROMPT_W-1:0] prompt_q;
    logic [AMP_W-1:0] abs_i;
    logic [AMP_W-1:0] abs_q;
    shifted_i = ((COMBINED_W + 4)'(s6_sum_i) <<< 4) >>> s6_sum_offset;
    shifted_q = ((COMBINED_W + 4)'(s6_sum_q) <<< 4) >>> s6_sum_offset;
    prompt_i = saturate_prompt(shifted_i);
    prompt_q = saturate_prompt(shifted_q);
    abs_i = AMP_W'(prompt_i < 0 ? -prompt_i : prompt_i);
    abs_q = AMP_W'(prompt_q < 0 ? -prompt_q : prompt_q);
    if (combine_stage[6].weigh) begin
      s6_value_i = s6_sum_i;
      s6_value_q = s6_sum_q;
      s6_value_boundary = s6_sum_boundary;
      s6_value_offset = s6_sum_offset;
      s6_abs_i = abs_i;
      s6_magnitude = (abs_i > abs_q) ? abs_i + (abs_q >> 1) : abs_q + (abs_i >> 1);
    end else begin
      s6_value_i = COMBINED_W'(s6_prompt0_i);
      s6_value_q = COMBINED_W'(s6_prompt0_q);
      s6_value_boundary = COMBINED_W'(s6_boundary0_i);
      s6_value_offset = OFFSET_W'(4);
      s6_abs_i = s6_abs_i0;
      s6_magnitude = s6_magnitude0;
    end
  end

  // Hand each symbol end of a combined channel to the combiner
  assign combine_push = s6_valid && s6_combined && s6_process;

  always_comb begin
    combine_entry.channel = s6_channel;
    combine_entry.prompt0_i = s6_prompt0_i;
    combine_entry.prompt0_q = s6_prompt0_q;
    combine_entry.prompt1_i = s6_prompt1_i;
    combine_entry.prompt1_q = s6_prompt1_q;
    combine_entry.negative = s6_value_i < 0;
    combine_entry.gain0 = s6_gain0;
    combine_entry.gain1 = s6_gain1;
    combine_entry.first = !combine_stage[6].use_weights;
    combine_entry.absent = combine_stage[6].absent;
    combine_entry.span = s6_span;
  end

  wr_trk_combine u_combine (
      .clk                (clk),
      .rst_n              (rst_n),
      .entry_valid        (combine_push),
      .entry              (combine_entry),
      .entry_frame        (s6_frame),
      .entry_ready        (combine_ready),
      .read_enable        (tap_read),
      .read_channel       (tap_channel),
      .read_word          (weights_read),
      .read_gain          (word_gain),
      .cover_both_weighted(cover_both_weighted),
      .cover_switch       (cover_switch),
      .cover_absent       (cover_absent),
      .cover_below_minimum(cover_below_minimum)
  );

  // Carry the combination of a symbol end to the loop and the output
  always_ff @(posedge clk) begin
    combine_stage[5:10] <= combine_stage[4:9];
  end

  assign s9_rotate   = combine_stage[9].rotate;
  assign s9_delta    = combine_stage[9].delta;
  assign s10_b_share = combine_stage[10].b_share;

endmodule

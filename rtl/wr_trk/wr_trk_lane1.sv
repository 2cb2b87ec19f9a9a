// Lane 1 derotation and sums

module wr_trk_lane1
  import wr_pkg::*;
  import wr_trk_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        tap_enable,
    input  logic                        tap_valid,
    input  logic signed [    TAP_W-1:0] tap_i,
    input  logic signed [    TAP_W-1:0] tap_q,
    input  logic        [   GAIN_W-1:0] tap_gain,
    input  logic        [          9:0] s1_phase_index,
    input  logic                        s2_read,
    input  logic        [CHANNEL_W-1:0] s2_channel,
    input  logic                        s3_fresh,
    input  logic                        s3_retime,
    input  logic                        s3_enable,
    input  logic        [  COUNT_W-1:0] s4_count,
    input  logic        [  COUNT_W-1:0] s4_last,
    input  logic                        s4_partial,
    input  logic signed [ROTATED_W-1:0] s4_rotated0_q,
    input  logic                        s7_rescale,
    input  logic                        s8_write,
    input  logic        [CHANNEL_W-1:0] s8_channel,
    output logic signed [ PROMPT_W-1:0] s4_prompt1_i,
    output logic signed [ PROMPT_W-1:0] s4_prompt1_q,
    output logic signed [   EDGE_W-1:0] s4_boundary0_q,
    output logic signed [   EDGE_W-1:0] s4_boundary1_i,
    output logic signed [   EDGE_W-1:0] s4_boundary1_q,
    output logic                        s4_absent,
    output logic signed [ PROMPT_W-1:0] s6_prompt1_i,
    output logic signed [ PROMPT_W-1:0] s6_prompt1_q,
    output logic        [   GAIN_W-1:0] s6_gain1,
    output logic        [   GAIN_W-1:0] s8_gain1
);

  // Lane 1's state as stored and staged after the sums. A late sum is dead once its boundary sum
  // is formed at the third sample, and a boundary sum is used only at the symbol end, so each pair
  // shares one field.
  typedef struct packed {
    logic signed [PROMPT_W-1:0] prompt_i;
    logic signed [PROMPT_W-1:0] prompt_q;
    logic signed [EDGE_W-1:0]   early0_q;
    logic signed [EDGE_W-1:0]   early_i;
    logic signed [EDGE_W-1:0]   early_q;
    logic signed [EDGE_W-1:0]   edge_i;
    logic signed [EDGE_W-1:0]   edge_q;
    logic signed [EDGE_W-1:0]   edge0_q;
    logic                       absent;
    logic [GAIN_W-1:0]          gain;
  } lane_state_t;

  // The last three fields stay in flops
  localparam int unsigned SIDE_W = EDGE_W + 1 + GAIN_W;
  localparam int unsigned MAIN_W = $bits(lane_state_t) - SIDE_W;

  // Refuse a field of the context that the stored state lacks
  if (LANE1_CTX_W != $bits(lane_state_t) + 3 * EDGE_W) begin : g_layout
    $error("lane 1 state does not cover lane1_ctx_t");
  end

  logic signed [    TAP_W-1:0] s1_sample_i;
  logic signed [    TAP_W-1:0] s1_sample_q;
  logic        [   GAIN_W-1:0] sample_gain    [1:7];
  logic                        sample_valid   [1:4];
  logic                        stage_enable   [4:7];
  logic signed [ROTATED_W-1:0] rotated_i;
  logic signed [ROTATED_W-1:0] rotated_q;
  logic        [   MAIN_W-1:0] main_read;
  logic        [   SIDE_W-1:0] side_read;
  lane_state_t                 lane_read;
  lane1_ctx_t                  s3_lane;
  lane1_ctx_t                  s4_lane;
  lane1_ctx_t                  s4_lane_next;
  lane_state_t                 lane_stage     [5:8];
  lane_state_t                 s7_lane_gained;
  logic signed [ PROMPT_W-1:0] s5_prompt1_i;
  logic signed [ PROMPT_W-1:0] s5_prompt1_q;
  logic signed [ PROMPT_W-1:0] s7_gained_i;
  logic signed [ PROMPT_W-1:0] s7_gained_q;
  logic        [   GAIN_W-1:0] s7_gained_gain;
  // verilator lint_off UNUSEDSIGNAL
  // Lane 1 keeps no amplitude of its own, and the write ports never read.
  logic        [    AMP_W-1:0] s7_gained_amp;
  logic        [   MAIN_W-1:0] main_unused;
  logic        [   SIDE_W-1:0] side_unused;
  // verilator lint_on UNUSEDSIGNAL

  // Stage 1: take lane 1's sample, zero while it is absent
  always_ff @(posedge clk) begin
    if (tap_enable) begin
      s1_sample_i    <= tap_valid ? tap_i : '0;
      s1_sample_q    <= tap_valid ? tap_q : '0;
      sample_gain[1] <= tap_gain;
      sample_valid[1] <= tap_valid;
    end
  end

  always_ff @(posedge clk) begin
    sample_gain[2:7]  <= sample_gain[1:6];
    sample_valid[2:4] <= sample_valid[1:3];
  end

  // Stages 2 to 4: derotate with lane 0's phase
  wr_trk_rotator #(
      .OUT_W(ROTATED_W)
  ) u_rotator (
      .clk        (clk),
      .phase_index(s1_phase_index),
      .sample_i   (s1_sample_i),
      .sample_q   (s1_sample_q),
      .rotated_i  (rotated_i),
      .rotated_q  (rotated_q)
  );

  wr_ram_2p #(
      .WIDTH(MAIN_W),
      .DEPTH(NUM_CHANNELS)
  ) u_lane_ram (
      .clk    (clk),
      .a_en   (s2_read),
      .a_we   (1'b0),
      .a_addr (s2_channel),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata(main_read),
      .b_en   (s8_write),
      .b_we   (1'b1),
      .b_addr (s8_channel),
      .b_wdata(lane_stage[8][SIDE_W+:MAIN_W]),
      .b_wmask('1),
      .b_rdata(main_unused)
  );

  wr_ram_2p #(
      .WIDTH(SIDE_W),
      .DEPTH(NUM_CHANNELS)
  ) u_side_ram (
      .clk    (clk),
      .a_en   (s2_read),
      .a_we   (1'b0),
      .a_addr (s2_channel),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata(side_read),
      .b_en   (s8_write),
      .b_we   (1'b1),
      .b_addr (s8_channel),
      .b_wdata(lane_stage[8][SIDE_W-1:0]),
      .b_wmask('1),
      .b_rdata(side_unused)
  );

  assign lane_read = {main_read, side_read};

  // Stage 3: give each shared field to both sums, then start or retime with lane 0
  always_comb begin
    s3_lane.prompt_i    = lane_read.prompt_i;
    s3_lane.prompt_q    = lane_read.prompt_q;
    s3_lane.early0_q    = lane_read.early0_q;
    s3_lane.late0_q     = lane_read.edge0_q;
    s3_lane.boundary0_q = lane_read.edge0_q;
    s3_lane.early_i     = lane_read.early_i;
    s3_lane.early_q     = lane_read.early_q;
    s3_lane.late_i      = lane_read.edge_i;
    s3_lane.late_q      = lane_read.edge_q;
    s3_lane.boundary_i  = lane_read.edge_i;
    s3_lane.boundary_q  = lane_read.edge_q;
    s3_lane.absent      = lane_read.absent;
    s3_lane.gain        = lane_read.gain;
    if (s3_fresh) begin
      s3_lane      = '0;
      s3_lane.gain = sample_gain[3];
    end
    if (s3_retime) begin
      s3_lane.prompt_i = '0;
      s3_lane.prompt_q = '0;
    end
  end

  // Move lane 1's stages only for combined channels
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_enable[4:7] <= '{default: 1'b0};
    end else begin
      stage_enable[4]   <= s3_enable;
      stage_enable[5:7] <= stage_enable[4:6];
    end
  end

  // Stage 4: add the sample
  wr_trk_accum1 u_accum (
      .rotated0_q   (s4_rotated0_q),
      .rotated1_i   (rotated_i),
      .rotated1_q   (rotated_q),
      .lane1_valid  (sample_valid[4]),
      .s4_count     (s4_count),
      .s4_last      (s4_last),
      .s4_partial   (s4_partial),
      .s4_lane1     (s4_lane),
      .s4_lane1_next(s4_lane_next),
      .s4_prompt1_i (s4_prompt1_i),
      .s4_prompt1_q (s4_prompt1_q),
      .s4_absent    (s4_absent)
  );

  assign s4_boundary0_q = s4_lane.boundary0_q;
  assign s4_boundary1_i = s4_lane.boundary_i;
  assign s4_boundary1_q = s4_lane.boundary_q;

  // Keep the late sums after the first two samples of a symbol, the boundary sums after the rest
  function automatic lane_state_t pack(input lane1_ctx_t lane, input logic keep_late);
    lane_state_t state;
    state.prompt_i = lane.prompt_i;
    state.prompt_q = lane.prompt_q;
    state.early0_q = lane.early0_q;
    state.early_i  = lane.early_i;
    state.early_q  = lane.early_q;
    state.edge_i   = keep_late ? lane.late_i : lane.boundary_i;
    state.edge_q   = keep_late ? lane.late_q : lane.boundary_q;
    state.edge0_q  = keep_late ? lane.late0_q : lane.boundary0_q;
    state.absent   = lane.absent;
    state.gain     = lane.gain;
    return state;
  endfunction

  always_ff @(posedge clk) begin
    if (s3_enable) begin
      s4_lane <= s3_lane;
    end
    if (stage_enable[4]) begin
      lane_stage[5] <= pack(s4_lane_next, (s4_count == '0) || (s4_count == COUNT_W'(1)));
      s5_prompt1_i  <= s4_prompt1_i;
      s5_prompt1_q  <= s4_prompt1_q;
    end
    if (stage_enable[5]) begin
      lane_stage[6] <= lane_stage[5];
      s6_prompt1_i  <= s5_prompt1_i;
      s6_prompt1_q  <= s5_prompt1_q;
    end
    if (stage_enable[6]) begin
      lane_stage[7] <= lane_stage[6];
    end
    if (stage_enable[7]) begin
      lane_stage[8] <= s7_lane_gained;
    end
  end

  assign s6_gain1 = lane_stage[6].gain;
  assign s8_gain1 = lane_stage[8].gain;

  // Stages 4 to 7: bring the prompt to a new gain of antenna B
  wr_trk_gain u_gain (
      .clk            (clk),
      .s4_sample_gain (sample_gain[4]),
      .s4_context_gain(s4_lane.gain),
      .s5_prompt_i    (lane_stage[5].prompt_i),
      .s5_prompt_q    (lane_stage[5].prompt_q),
      .s5_amp         ('0),
      .s7_prompt_i    (s7_gained_i),
      .s7_prompt_q    (s7_gained_q),
      .s7_amp         (s7_gained_amp),
      .s7_gain        (s7_gained_gain)
  );

  always_comb begin
    s7_lane_gained = lane_stage[7];
    if (sample_gain[7] != lane_stage[7].gain && s7_rescale) begin
      s7_lane_gained.prompt_i = s7_gained_i;
      s7_lane_gained.prompt_q = s7_gained_q;
      s7_lane_gained.gain     = s7_gained_gain;
    end
  end

endmodule

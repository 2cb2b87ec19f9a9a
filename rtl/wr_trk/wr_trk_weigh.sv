// Weighted sum of the two lanes at a symbol end

module wr_trk_weigh
  import wr_pkg::*;
  import wr_trk_pkg::*;
#(
    parameter int unsigned FACTOR_W = WEIGHT_W
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         s4_enable,
    input  logic signed [  FACTOR_W-1:0] s4_weight0_i,
    input  logic signed [  FACTOR_W-1:0] s4_weight0_q,
    input  logic signed [  FACTOR_W-1:0] s4_weight1_i,
    input  logic signed [  FACTOR_W-1:0] s4_weight1_q,
    input  logic        [  OFFSET_W-1:0] s4_offset,
    input  logic                         s4_absent,
    input  logic signed [  PROMPT_W-1:0] s4_prompt0_i,
    input  logic signed [  PROMPT_W-1:0] s4_prompt0_q,
    input  logic signed [  PROMPT_W-1:0] s4_prompt1_i,
    input  logic signed [  PROMPT_W-1:0] s4_prompt1_q,
    input  logic signed [    EDGE_W-1:0] s4_boundary0_i,
    input  logic signed [    EDGE_W-1:0] s4_boundary0_q,
    input  logic signed [    EDGE_W-1:0] s4_boundary1_i,
    input  logic signed [    EDGE_W-1:0] s4_boundary1_q,
    output logic signed [COMBINED_W-1:0] s6_sum_i,
    output logic signed [COMBINED_W-1:0] s6_sum_q,
    output logic signed [COMBINED_W-1:0] s6_boundary,
    output logic        [  OFFSET_W-1:0] s6_offset
);

  // Each product is split at the middle of its second factor, as wr_mult splits it
  localparam int unsigned PROMPT_LOW_W = PROMPT_W / 2;
  localparam int unsigned EDGE_LOW_W = EDGE_W / 2;
  localparam int unsigned PART_W = FACTOR_W + PROMPT_LOW_W + 1;

  logic signed [FACTOR_W-1:0] weight     [2][2];
  logic signed [PROMPT_W-1:0] prompt     [2][2];
  logic signed [  EDGE_W-1:0] boundary   [2][2];
  logic signed [  PART_W-1:0] prompt_low [2][4];
  logic signed [  PART_W-1:0] prompt_high[2][4];
  logic signed [  PART_W-1:0] edge_low   [2][2];
  logic signed [  PART_W-1:0] edge_high  [2][2];
  logic        [OFFSET_W-1:0] s5_offset;
  logic                       s5_enable;

  // Hold the operands at zero outside a weighted symbol end, and lane 1 while it is absent
  always_comb begin
    weight[0][0]   = s4_enable ? s4_weight0_i : '0;
    weight[0][1]   = s4_enable ? s4_weight0_q : '0;
    weight[1][0]   = (s4_enable && !s4_absent) ? s4_weight1_i : '0;
    weight[1][1]   = (s4_enable && !s4_absent) ? s4_weight1_q : '0;
    prompt[0][0]   = s4_prompt0_i;
    prompt[0][1]   = s4_prompt0_q;
    prompt[1][0]   = s4_prompt1_i;
    prompt[1][1]   = s4_prompt1_q;
    boundary[0][0] = s4_boundary0_i;
    boundary[0][1] = s4_boundary0_q;
    boundary[1][0] = s4_boundary1_i;
    boundary[1][1] = s4_boundary1_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_enable <= 1'b0;
    end else begin
      s5_enable <= s4_enable;
    end
  end

  // Stage 5: partial products of w_i P_i, w_i P_q, w_q P_q, w_q P_i and of w_i B_i, w_q B_q
  always_ff @(posedge clk) begin
    if (s4_enable) begin
      for (int lane = 0; lane < 2; lane++) begin
        for (int term = 0; term < 4; term++) begin
          logic signed [FACTOR_W-1:0] factor;
          logic signed [PROMPT_W-1:0] value;
          factor = weight[lane][term/2];
          value  = prompt[lane][(term%2)^(term/2)];
          prompt_low[lane][term] <= PART_W'(factor) * PART_W'($signed(
              {1'b0, value[PROMPT_LOW_W-1:0]}
          ));
          prompt_high[lane][term] <= PART_W'(factor) * PART_W'($signed(
              value[PROMPT_W-1:PROMPT_LOW_W]
          ));
        end
        for (int term = 0; term < 2; term++) begin
          edge_low[lane][term] <= PART_W'(weight[lane][term]) * PART_W'($signed(
              {1'b0, boundary[lane][term][EDGE_LOW_W-1:0]}
          ));
          edge_high[lane][term] <= PART_W'(weight[lane][term]) * PART_W'($signed(
              boundary[lane][term][EDGE_W-1:EDGE_LOW_W]
          ));
        end
      end
      s5_offset <= s4_offset;
    end
  end

  // Stage 6: add the halves and the lanes, Re(w P), Im(w P) and Re(w B)
  always_ff @(posedge clk) begin
    logic signed [COMBINED_W-1:0] sum_i;
    logic signed [COMBINED_W-1:0] sum_q;
    logic signed [COMBINED_W-1:0] sum_b;
    logic signed [COMBINED_W-1:0] part  [4];
    if (s5_enable) begin
      sum_i = '0;
      sum_q = '0;
      sum_b = '0;
      for (int lane = 0; lane < 2; lane++) begin
        for (int term = 0; term < 4; term++) begin
          part[term] = (COMBINED_W'(prompt_high[lane][term]) <<< PROMPT_LOW_W) +
            COMBINED_W'(prompt_low[lane][term]);
        end
        sum_i = sum_i + part[0] - part[2];
        sum_q = sum_q + part[1] + part[3];
        sum_b = sum_b + (COMBINED_W'(edge_high[lane][0]) <<< EDGE_LOW_W) +
          COMBINED_W'(edge_low[lane][0]) - (COMBINED_W'(edge_high[lane][1]) <<< EDGE_LOW_W) -
          COMBINED_W'(edge_low[lane][1]);
      end
      s6_sum_i    <= sum_i;
      s6_sum_q    <= sum_q;
      s6_boundary <= sum_b;
      s6_offset   <= s5_offset;
    end
  end

endmodule

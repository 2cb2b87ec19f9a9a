// Lane 1 symbol accumulation

module wr_trk_accum1
  import wr_pkg::*;
  import wr_trk_pkg::*;
(
    input  logic signed [ROTATED_W-1:0] rotated0_q,
    input  logic signed [ROTATED_W-1:0] rotated1_i,
    input  logic signed [ROTATED_W-1:0] rotated1_q,
    input  logic                        lane1_valid,
    input  logic        [  COUNT_W-1:0] s4_count,
    input  logic        [  COUNT_W-1:0] s4_last,
    input  logic                        s4_partial,
    input  lane1_ctx_t                  s4_lane1,
    output lane1_ctx_t                  s4_lane1_next,
    output logic signed [ PROMPT_W-1:0] s4_prompt1_i,
    output logic signed [ PROMPT_W-1:0] s4_prompt1_q,
    output logic                        s4_absent
);

  logic dump;

  // Follow lane 0's counters, so both lanes end their symbols together
  always_comb begin
    s4_lane1_next = s4_lane1;
    dump = (s4_count == s4_last);
    s4_prompt1_i = s4_lane1.prompt_i + PROMPT_W'(rotated1_i);
    s4_prompt1_q = s4_lane1.prompt_q + PROMPT_W'(rotated1_q);
    s4_absent = s4_lane1.absent || !lane1_valid;

    // Sum the edges of lane 1 and the quadrature edges of lane 0
    if (s4_count == s4_last - 1'b1) begin
      s4_lane1_next.early0_q = EDGE_W'(rotated0_q);
      s4_lane1_next.early_i  = EDGE_W'(rotated1_i);
      s4_lane1_next.early_q  = EDGE_W'(rotated1_q);
    end else if (dump) begin
      s4_lane1_next.early0_q = s4_lane1.early0_q + EDGE_W'(rotated0_q);
      s4_lane1_next.early_i  = s4_lane1.early_i + EDGE_W'(rotated1_i);
      s4_lane1_next.early_q  = s4_lane1.early_q + EDGE_W'(rotated1_q);
    end
    if (s4_count == '0) begin
      s4_lane1_next.late0_q = EDGE_W'(rotated0_q);
      s4_lane1_next.late_i  = EDGE_W'(rotated1_i);
      s4_lane1_next.late_q  = EDGE_W'(rotated1_q);
    end else if (s4_count == COUNT_W'(1)) begin
      s4_lane1_next.late0_q = s4_lane1.late0_q + EDGE_W'(rotated0_q);
      s4_lane1_next.late_i  = s4_lane1.late_i + EDGE_W'(rotated1_i);
      s4_lane1_next.late_q  = s4_lane1.late_q + EDGE_W'(rotated1_q);
    end
    if (s4_count == COUNT_W'(2)) begin
      s4_lane1_next.boundary0_q = s4_lane1_next.early0_q + s4_lane1_next.late0_q;
      s4_lane1_next.boundary_i  = s4_lane1_next.early_i + s4_lane1_next.late_i;
      s4_lane1_next.boundary_q  = s4_lane1_next.early_q + s4_lane1_next.late_q;
    end

    // Report an absent sample with the symbol that holds it
    if (dump) begin
      s4_lane1_next.prompt_i = '0;
      s4_lane1_next.prompt_q = '0;
    end else begin
      s4_lane1_next.prompt_i = s4_prompt1_i;
      s4_lane1_next.prompt_q = s4_prompt1_q;
    end
    s4_lane1_next.absent = s4_absent && !(dump && !s4_partial);
  end

endmodule

// Sample derotation by the loop phase

module wr_trk_rotator
  import wr_pkg::*;
#(
    parameter int unsigned OUT_W = TAP_W + 1
) (
    input  logic                    clk,
    input  logic        [      9:0] phase_index,
    input  logic signed [TAP_W-1:0] sample_i,
    input  logic signed [TAP_W-1:0] sample_q,
    output logic signed [OUT_W-1:0] rotated_i,
    output logic signed [OUT_W-1:0] rotated_q
);

  localparam int unsigned ROM_INDEX_W = 9;
  localparam int unsigned TRIG_W = 16;
  localparam int unsigned PRODUCT_W = TAP_W + TRIG_W;
  localparam int unsigned TRIG_SHIFT = 15;
  localparam logic signed [PRODUCT_W:0] ROUND_HALF = (PRODUCT_W + 1)'(1) <<< (TRIG_SHIFT - 1);

  logic        [ROM_INDEX_W-1:0] cosine_index;
  logic        [ROM_INDEX_W-1:0] sine_index;
  logic        [     TRIG_W-1:0] cosine_read;
  logic        [     TRIG_W-1:0] sine_read;

  logic        [            1:0] quadrant;
  logic signed [     TRIG_W-1:0] cosine_base;
  logic signed [     TRIG_W-1:0] sine_base;
  logic signed [      TAP_W-1:0] held_i;
  logic signed [      TAP_W-1:0] held_q;
  logic signed [     TRIG_W-1:0] cosine;
  logic signed [     TRIG_W-1:0] sine;

  logic signed [  PRODUCT_W-1:0] product_ic;
  logic signed [  PRODUCT_W-1:0] product_qs;
  logic signed [  PRODUCT_W-1:0] product_qc;
  logic signed [  PRODUCT_W-1:0] product_is;
  logic signed [    PRODUCT_W:0] sum_i;
  logic signed [    PRODUCT_W:0] sum_q;

  // Look up the quarter wave at the top ten bits of the phase
  assign cosine_index = {1'b0, phase_index[7:0]};
  assign sine_index   = ROM_INDEX_W'(256) - cosine_index;

  wr_trk_cosine_rom u_cosine_rom (
      .index(cosine_index),
      .value(cosine_read)
  );

  wr_trk_cosine_rom u_sine_rom (
      .index(sine_index),
      .value(sine_read)
  );

  always_ff @(posedge clk) begin
    quadrant    <= phase_index[9:8];
    cosine_base <= $signed(cosine_read);
    sine_base   <= $signed(sine_read);
    held_i      <= sample_i;
    held_q      <= sample_q;
  end

  // Unfold the quadrant
  always_comb begin
    case (quadrant)
      2'd0: begin
        cosine = cosine_base;
        sine   = sine_base;
      end
      2'd1: begin
        cosine = -sine_base;
        sine   = cosine_base;
      end
      2'd2: begin
        cosine = -cosine_base;
        sine   = -sine_base;
      end
      default: begin
        cosine = sine_base;
        sine   = -cosine_base;
      end
    endcase
  end

  // Multiply by cos - j sin
  wr_mult #(
      .A_W(TAP_W),
      .B_W(TRIG_W)
  ) u_mult_ic (
      .clk    (clk),
      .a      (held_i),
      .b      (cosine),
      .product(product_ic)
  );

  wr_mult #(
      .A_W(TAP_W),
      .B_W(TRIG_W)
  ) u_mult_qs (
      .clk    (clk),
      .a      (held_q),
      .b      (sine),
      .product(product_qs)
  );

  wr_mult #(
      .A_W(TAP_W),
      .B_W(TRIG_W)
  ) u_mult_qc (
      .clk    (clk),
      .a      (held_q),
      .b      (cosine),
      .product(product_qc)
  );

  wr_mult #(
      .A_W(TAP_W),
      .B_W(TRIG_W)
  ) u_mult_is (
      .clk    (clk),
      .a      (held_i),
      .b      (sine),
      .product(product_is)
  );

  // Round to nearest, halves up
  assign sum_i = (PRODUCT_W + 1)'(product_ic) + (PRODUCT_W + 1)'(product_qs) + ROUND_HALF;
  assign sum_q = (PRODUCT_W + 1)'(product_qc) - (PRODUCT_W + 1)'(product_is) + ROUND_HALF;
  assign rotated_i = OUT_W'(sum_i >>> TRIG_SHIFT);
  assign rotated_q = OUT_W'(sum_q >>> TRIG_SHIFT);

endmodule

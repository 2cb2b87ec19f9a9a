// Timing search offset metric

module wr_tsrch_metric
  import wr_pkg::*;
#(
    parameter int unsigned TOTAL_W  = 32,
    parameter int unsigned METRIC_W = TOTAL_W + 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          valid,
    input  logic                          coherent,
    input  logic        [    TOTAL_W-1:0] total,
    input  logic signed [    TOTAL_W-1:0] total_difference,
    input  logic signed [    TOTAL_W-1:0] cross_i,
    input  logic signed [    TOTAL_W-1:0] cross_q,
    input  logic        [LANE_SHIFT_W:0]  cross_shift,
    output logic        [   METRIC_W-1:0] metric
);

  // Widths of the magnitudes
  localparam int unsigned ABS_W = TOTAL_W;
  localparam int unsigned CROSS_MAG_W = TOTAL_W - 1;
  localparam int unsigned SCALED_W = TOTAL_W;
  localparam int unsigned MAG_IN_W = TOTAL_W + 1;
  localparam int unsigned MAG_OUT_W = MAG_IN_W + 1;
  localparam int unsigned PRODUCT_W = CROSS_MAG_W + 9;
  localparam int unsigned SCALE_SHIFT = 7;
  localparam int unsigned SHIFT_W = LANE_SHIFT_W + 1;

  logic                         stage1_valid;
  logic                         stage2_valid;

  // Stage 1: cross magnitude
  logic        [     ABS_W-1:0] abs_cross_i;
  logic        [     ABS_W-1:0] abs_cross_q;
  // verilator lint_off UNUSEDSIGNAL
  // The value bounds keep the top bits of these three clear, so each stage takes the bits below.
  logic        [  MAG_OUT_W-1:0] cross_magnitude;
  logic        [ PRODUCT_W-1:0] scaled_cross;
  logic        [  MAG_OUT_W-1:0] spread;
  // verilator lint_on UNUSEDSIGNAL
  logic                         stage1_coherent;
  logic        [   TOTAL_W-1:0] stage1_total;
  logic        [     ABS_W-1:0] stage1_abs_difference;
  logic        [CROSS_MAG_W-1:0] stage1_cross;
  logic        [   SHIFT_W-1:0] stage1_shift;

  // Stage 2: shift scaling
  logic        [ PRODUCT_W-1:0] scaled_product;
  logic                         stage2_coherent;
  logic        [   TOTAL_W-1:0] stage2_total;
  logic        [     ABS_W-1:0] stage2_abs_difference;
  logic        [  SCALED_W-1:0] stage2_scaled;

  // Magnitude of (a, b) as max(h, h - h/8 + l/2) with h the larger and l the smaller
  function automatic logic [MAG_OUT_W-1:0] magnitude(input logic [MAG_IN_W-1:0] a,
                                                     input logic [MAG_IN_W-1:0] b);
    logic [MAG_OUT_W-1:0] high;
    logic [MAG_OUT_W-1:0] low;
    logic [MAG_OUT_W-1:0] blend;
    high  = (a > b) ? MAG_OUT_W'(a) : MAG_OUT_W'(b);
    low   = (a > b) ? MAG_OUT_W'(b) : MAG_OUT_W'(a);
    blend = high - (high >> 3) + (low >> 1);
    return (blend > high) ? blend : high;
  endfunction

  // Take absolute values
  assign abs_cross_i = ABS_W'(cross_i < 0 ? -cross_i : cross_i);
  assign abs_cross_q = ABS_W'(cross_q < 0 ? -cross_q : cross_q);
  assign cross_magnitude = magnitude(MAG_IN_W'(abs_cross_i), MAG_IN_W'(abs_cross_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
    end else begin
      stage1_valid <= valid;
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (valid) begin
      stage1_coherent       <= coherent;
      stage1_total          <= total;
      stage1_abs_difference <= ABS_W'(total_difference < 0 ? -total_difference : total_difference);
      stage1_cross          <= CROSS_MAG_W'(cross_magnitude);
      stage1_shift          <= cross_shift;
    end
  end

  // Scale by 2^(-s/2), with 181/256 standing for the odd half step
  assign scaled_product = stage1_shift[0] ?
      (PRODUCT_W'(stage1_cross) << 7) + (PRODUCT_W'(stage1_cross) << 5) +
      (PRODUCT_W'(stage1_cross) << 4) + (PRODUCT_W'(stage1_cross) << 2) +
      PRODUCT_W'(stage1_cross) : PRODUCT_W'(stage1_cross) << 8;
  assign scaled_cross = scaled_product >> (SCALE_SHIFT + 32'(stage1_shift[SHIFT_W-1:1]));

  always_ff @(posedge clk) begin
    if (stage1_valid) begin
      stage2_coherent       <= stage1_coherent;
      stage2_total          <= stage1_total;
      stage2_abs_difference <= stage1_abs_difference;
      stage2_scaled         <= SCALED_W'(scaled_cross);
    end
  end

  // Add the spread of the two lanes to the energy, or take the energy alone
  assign spread = magnitude(MAG_IN_W'(stage2_abs_difference), MAG_IN_W'(stage2_scaled));

  always_ff @(posedge clk) begin
    if (stage2_valid) begin
      metric <= stage2_coherent ? METRIC_W'(stage2_total) + METRIC_W'(spread) :
          METRIC_W'(stage2_total);
    end
  end

endmodule

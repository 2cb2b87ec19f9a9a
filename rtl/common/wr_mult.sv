// Two-stage signed multiplier

module wr_mult #(
    parameter int unsigned A_W = 16,
    parameter int unsigned B_W = 16,
    parameter int unsigned PRODUCT_W = A_W + B_W
) (
    input  logic                        clk,
    input  logic signed [      A_W-1:0] a,
    input  logic signed [      B_W-1:0] b,
    output logic signed [PRODUCT_W-1:0] product
);

  localparam int unsigned LOW_W = B_W / 2;
  localparam int unsigned HIGH_W = B_W - LOW_W;
  localparam int unsigned LOW_PRODUCT_W = A_W + LOW_W + 1;
  localparam int unsigned HIGH_PRODUCT_W = A_W + HIGH_W;

  logic signed [ LOW_PRODUCT_W-1:0] partial_low;
  logic signed [HIGH_PRODUCT_W-1:0] partial_high;

  // Multiply by each half of b
  always_ff @(posedge clk) begin
    partial_low  <= LOW_PRODUCT_W'(a) * LOW_PRODUCT_W'($signed({1'b0, b[LOW_W-1:0]}));
    partial_high <= HIGH_PRODUCT_W'(a) * HIGH_PRODUCT_W'($signed(b[B_W-1:LOW_W]));
  end

  // Add the halves
  always_ff @(posedge clk) begin
    product <= (PRODUCT_W'(partial_high) <<< LOW_W) + PRODUCT_W'(partial_low);
  end

endmodule

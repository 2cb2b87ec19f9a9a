// Two-stage signed multiplier

module wr_ddc_mult #(
    parameter int unsigned A_W = 18,
    parameter int unsigned B_W = 16
) (
    input  logic                      clk,
    input  logic signed [    A_W-1:0] a,
    input  logic signed [    B_W-1:0] b,
    output logic signed [A_W+B_W-1:0] product
);

  localparam int unsigned LOW_W = B_W / 2;
  localparam int unsigned HIGH_W = B_W - LOW_W;

  logic signed [A_W+LOW_W:0]    low_part;
  logic signed [A_W+HIGH_W-1:0] high_part;

  // Form the partial products on the low and high halves of b
  always_ff @(posedge clk) begin
    low_part  <= a * $signed({1'b0, b[LOW_W-1:0]});
    high_part <= a * $signed(b[B_W-1:LOW_W]);
  end

  // Add the shifted halves
  always_ff @(posedge clk) begin
    product <= ((A_W + B_W)'(high_part) <<< LOW_W) + (A_W + B_W)'(low_part);
  end

endmodule

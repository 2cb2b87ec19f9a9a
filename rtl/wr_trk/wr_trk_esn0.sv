// Tracker Es/N0 ratio

module wr_trk_esn0
  import wr_pkg::*;
  import wr_trk_pkg::*;
(
    input  logic                 clk,
    input  logic [MU_ROOT_W-1:0] s5_mu_root,
    input  logic [     M2_W-1:0] s7_m2,
    input  logic                 s9_moments_valid,
    output logic [   ESN0_W-1:0] s10_esn0
);

  logic        [              15:0] variance_mantissa;
  logic        [VARIANCE_EXP_W-1:0] variance_exponent;
  logic signed [   MU_SQUARE_W-1:0] mu_square;
  logic signed [    VARIANCE_W-1:0] s7_variance;
  logic signed [   MU_SQUARE_W-1:0] s8_mu_square;
  logic                             s8_no_variance;
  logic                             s9_no_variance;
  logic        [VARIANCE_EXP_W-1:0] s9_variance_exponent;
  logic                             s10_no_variance;
  logic        [VARIANCE_EXP_W-1:0] s10_variance_exponent;
  logic                             s10_moments_valid;
  logic signed [ESN0_PRODUCT_W-1:0] esn0_product;

  // Stages 5 to 7: variance of the moment value, both terms with 16 fraction bits
  wr_mult #(
      .A_W(MU_ROOT_W + 1),
      .B_W(MU_ROOT_W + 1)
  ) u_mu_square (
      .clk    (clk),
      .a      ($signed({1'b0, s5_mu_root})),
      .b      ($signed({1'b0, s5_mu_root})),
      .product(mu_square)
  );

  assign s7_variance = (VARIANCE_W'(s7_m2) << M2_ALIGN) - VARIANCE_W'(mu_square);

  wr_trk_recip #(
      .VALUE_W   (VARIANCE_W - 1),
      .EXPONENT_W(VARIANCE_EXP_W)
  ) u_variance_recip (
      .clk     (clk),
      .value   (s7_variance[VARIANCE_W-2:0]),
      .mantissa(variance_mantissa),
      .exponent(variance_exponent)
  );

  // Carry the variance flags to the product
  always_ff @(posedge clk) begin
    // Scale the squared mean by 1 + 1/32 + 1/64, which undoes two noises that add to the
    // variance of every moment value: that of the amplitude average (1/31 of the symbol noise)
    // and that of the learned transition losses (1/64 of it).
    s8_mu_square          <= mu_square + (mu_square >>> 5) + (mu_square >>> 6);
    s8_no_variance        <= (s7_variance <= 0);
    s9_no_variance        <= s8_no_variance;
    s9_variance_exponent  <= variance_exponent;
    s10_no_variance       <= s9_no_variance;
    s10_variance_exponent <= s9_variance_exponent;
    s10_moments_valid     <= s9_moments_valid;
  end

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
    esn0_shifted = (esn0_product >>> 8) >>> s10_variance_exponent;
    if (!s10_moments_valid) begin
      s10_esn0 = '0;
    end else if (s10_no_variance || (esn0_shifted > $signed(ESN0_PRODUCT_W'(16'hffff)))) begin
      s10_esn0 = 16'hffff;
    end else begin
      s10_esn0 = ESN0_W'(esn0_shifted);
    end
  end

endmodule

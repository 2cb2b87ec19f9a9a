// Normalisation by a reciprocal, with saturation

module wr_trk_scale #(
    parameter int unsigned VALUE_W = 22,
    parameter int unsigned EXPONENT_W = 5,
    parameter int unsigned SHIFT = 7,
    parameter int unsigned OUT_W = 12
) (
    input  logic                         clk,
    input  logic signed [   VALUE_W-1:0] value,
    input  logic        [          15:0] mantissa,
    input  logic        [EXPONENT_W-1:0] exponent,
    input  logic        [           5:0] offset,
    output logic signed [     OUT_W-1:0] scaled
);

  localparam int unsigned MANTISSA_W = 17;
  localparam int unsigned PRODUCT_W = VALUE_W + MANTISSA_W;
  localparam int unsigned SHIFT_W = EXPONENT_W + 3;

  // An offset of 4 leaves the value at its own scale
  localparam int unsigned OFFSET_UNIT = 4;

  logic signed [ PRODUCT_W-1:0] product;
  logic        [EXPONENT_W-1:0] exponent_delay;
  logic        [EXPONENT_W-1:0] exponent_product;
  logic        [           5:0] offset_delay;
  logic        [           5:0] offset_product;
  logic        [   SHIFT_W-1:0] shift;
  logic signed [ PRODUCT_W-1:0] shifted;

  wr_mult #(
      .A_W(MANTISSA_W),
      .B_W(VALUE_W)
  ) u_mult (
      .clk    (clk),
      .a      ($signed({1'b0, mantissa})),
      .b      (value),
      .product(product)
  );

  // Delay the exponent and the offset with the product
  always_ff @(posedge clk) begin
    exponent_delay   <= exponent;
    exponent_product <= exponent_delay;
    offset_delay     <= offset;
    offset_product   <= offset_delay;
  end

  // Shift down and saturate
  assign shift   = SHIFT_W'(exponent_product) + SHIFT_W'(SHIFT) + SHIFT_W'(offset_product) -
      SHIFT_W'(OFFSET_UNIT);
  assign shifted = product >>> shift;

  always_comb begin
    if (shifted > PRODUCT_W'((1 << (OUT_W - 1)) - 1)) begin
      scaled = OUT_W'((1 << (OUT_W - 1)) - 1);
    end else if (shifted < -PRODUCT_W'(1 << (OUT_W - 1))) begin
      scaled = OUT_W'(-(1 << (OUT_W - 1)));
    end else begin
      scaled = OUT_W'(shifted);
    end
  end

endmodule

// Reciprocal as a mantissa and an exponent

module wr_trk_recip #(
    parameter int unsigned VALUE_W = 22,
    parameter int unsigned EXPONENT_W = 5
) (
    input  logic                  clk,
    input  logic [   VALUE_W-1:0] value,
    output logic [          15:0] mantissa,
    output logic [EXPONENT_W-1:0] exponent
);

  localparam int unsigned INDEX_W = 6;

  logic [   VALUE_W-1:0] clamped;
  logic [EXPONENT_W-1:0] leading;
  logic [   INDEX_W-1:0] index;
  logic [          15:0] mantissa_read;

  // Find the leading one, taking zero as one
  assign clamped = (value == '0) ? VALUE_W'(1) : value;

  always_comb begin
    leading = '0;
    for (int bit_index = 0; bit_index < VALUE_W; bit_index++) begin
      if (clamped[bit_index]) begin
        leading = EXPONENT_W'(bit_index);
      end
    end
  end

  // Take the six bits below it as the table index
  assign index = INDEX_W'({clamped, INDEX_W'(0)} >> leading);

  wr_trk_recip_rom u_recip_rom (
      .index(index),
      .value(mantissa_read)
  );

  always_ff @(posedge clk) begin
    mantissa <= mantissa_read;
    exponent <= leading;
  end

endmodule

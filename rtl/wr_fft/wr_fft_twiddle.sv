// Twiddle lookup with eighth-circle folding

module wr_fft_twiddle
  import wr_fft_pkg::*;
(
    input  logic                              clk,
    input  logic        [TWIDDLE_INDEX_W-1:0] index,
    output logic signed [      TWIDDLE_W-1:0] w_re,
    output logic signed [      TWIDDLE_W-1:0] w_im
);

  // Fold the half circle onto the table: index 0 to 1,023 is 0 to pi
  logic [ 8:0] table_index;
  logic [ 1:0] octant;
  logic [15:0] cosine;
  logic [15:0] sine;

  assign octant = index[9:8];

  always_comb begin
    case (octant)
      2'd0: table_index = {1'b0, index[7:0]};
      2'd1: table_index = 9'd256 - {1'b0, index[7:0]};
      2'd2: table_index = {1'b0, index[7:0]};
      default: table_index = 9'd256 - {1'b0, index[7:0]};
    endcase
  end

  wr_fft_twiddle_rom u_rom (
      .index (table_index),
      .cosine(cosine),
      .sine  (sine)
  );

  // W = cos - j sin of the angle, registered
  always_ff @(posedge clk) begin
    case (octant)
      2'd0: begin
        w_re <= $signed(cosine);
        w_im <= -$signed(sine);
      end
      2'd1: begin
        w_re <= $signed(sine);
        w_im <= -$signed(cosine);
      end
      2'd2: begin
        w_re <= -$signed(sine);
        w_im <= -$signed(cosine);
      end
      default: begin
        w_re <= -$signed(cosine);
        w_im <= -$signed(sine);
      end
    endcase
  end

endmodule

// NCO sine and cosine

module wr_ddc_nco
  import wr_ddc_pkg::*;
(
    input  logic        [PHASE_TOP_W-1:0] phase,
    output logic signed [     SINE_W-1:0] sine,
    output logic signed [     SINE_W-1:0] cosine
);

  logic        [       1:0] quadrant;
  logic        [       7:0] index;
  logic signed [SINE_W-1:0] table_direct;
  logic signed [SINE_W-1:0] table_mirror;

  // Fold the phase onto the first quadrant
  assign quadrant     = phase[PHASE_TOP_W-1-:2];
  assign index        = phase[7:0];
  assign table_direct = SINE_W'(wr_ddc_tables_pkg::quarter_sine(index));
  assign table_mirror = SINE_W'(wr_ddc_tables_pkg::quarter_sine(~index));

  always_comb begin
    case (quadrant)
      2'd0: begin
        sine   = table_direct;
        cosine = table_mirror;
      end
      2'd1: begin
        sine   = table_mirror;
        cosine = -table_direct;
      end
      2'd2: begin
        sine   = -table_direct;
        cosine = -table_mirror;
      end
      default: begin
        sine   = -table_mirror;
        cosine = table_direct;
      end
    endcase
  end

endmodule

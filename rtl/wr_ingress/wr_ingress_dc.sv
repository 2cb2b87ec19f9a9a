// DC remover for one rail

module wr_ingress_dc
  import wr_pkg::*;
#(
    parameter int unsigned LEVEL_W = 18
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      valid,
    input  logic        [        3:0] shift,
    input  logic signed [  ADC_W-1:0] sample,
    output logic signed [LEVEL_W-1:0] level
);

  localparam int unsigned ESTIMATE_FRAC_W = 16;
  localparam int unsigned ESTIMATE_W = ADC_W + ESTIMATE_FRAC_W + 2;
  localparam int unsigned LEVEL_FRAC_W = LEVEL_W - ADC_W - 2;

  logic signed [ESTIMATE_W-1:0] estimate;
  logic signed [ESTIMATE_W-1:0] error;
  logic                         bypass;

  // Subtract the estimate; a shift of 0 turns the remover off
  assign bypass = (shift == 4'd0);
  assign error  = (ESTIMATE_W'(sample) <<< ESTIMATE_FRAC_W) - (bypass ? '0 : estimate);

  // Move the estimate by the error over 2^shift
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      estimate <= '0;
    end else if (valid) begin
      if (bypass) begin
        estimate <= '0;
      end else begin
        estimate <= estimate + (error >>> shift);
      end
    end
  end

  // Keep four fraction bits of the output
  always_ff @(posedge clk) begin
    if (valid) begin
      level <= error[ESTIMATE_FRAC_W-LEVEL_FRAC_W+:LEVEL_W];
    end
  end

endmodule

// Clock gate cell model

module sg13g2_lgcp_1 (
    input  logic CLK,
    input  logic GATE,
    output logic GCLK
);

  logic gate_latched;

  // Open the latch while the clock is low
  always_latch begin
    if (!CLK) begin
      gate_latched = GATE;
    end
  end

  assign GCLK = CLK & gate_latched;

endmodule

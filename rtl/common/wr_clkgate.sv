// Clock gate wrapper

module wr_clkgate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic gclk
);

`ifdef WR_TECH_CELLS
  // Use the kit's integrated clock gate, whose latch opens while the clock is low
  sg13g2_lgcp_1 u_cell (
      .CLK (clk),
      .GATE(enable | test_enable),
      .GCLK(gclk)
  );
`else
  logic enable_latched;

  // Latch the enable while the clock is low so the gated clock never glitches
  always_latch begin
    if (!clk) begin
      enable_latched = enable | test_enable;
    end
  end

  assign gclk = clk & enable_latched;
`endif

endmodule

// Clock gate wrapper

module wr_clkgate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic gclk
);

  logic enable_latched;

  // Latch the enable while the clock is low so the gated clock never glitches
  always_latch begin
    if (!clk) begin
      enable_latched = enable | test_enable;
    end
  end

  assign gclk = clk & enable_latched;

endmodule

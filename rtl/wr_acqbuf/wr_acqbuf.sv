// Search quantizer and window ring

module wr_acqbuf
  import wr_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    wr_tap_if.sink      taps,
    wr_window_if.acqbuf windows
);
endmodule

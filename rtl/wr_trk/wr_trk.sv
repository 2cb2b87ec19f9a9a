// Carrier and timing tracking

module wr_trk
  import wr_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    wr_tap_if.sink      taps,
    wr_symbol_if.source symbols,
    wr_event_if.source  events
);
endmodule

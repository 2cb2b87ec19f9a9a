// Symbol timing search

module wr_tsrch
  import wr_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    wr_tap_if.sink     taps,
    wr_event_if.source events
);
endmodule

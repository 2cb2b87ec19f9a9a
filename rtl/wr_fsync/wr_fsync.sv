// Frame sync and soft-symbol buffer

module wr_fsync
  import wr_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    wr_tap_if.sink     taps,
    wr_symbol_if.sink  symbols,
    wr_vitjob_if.fsync jobs,
    wr_event_if.source events
);
endmodule

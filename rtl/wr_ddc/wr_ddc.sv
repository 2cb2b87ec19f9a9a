// Time-shared mixer and halfband cascade

module wr_ddc
  import wr_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    wr_frame_if.ddc  frames,
    wr_token_if.sink tokens,
    wr_tap_if.source taps
);
endmodule

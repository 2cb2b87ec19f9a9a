// Polyphase channelizer

module wr_chan
  import wr_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    wr_sample_if.sink samples,
    wr_frame_if.chan  frames
);
endmodule

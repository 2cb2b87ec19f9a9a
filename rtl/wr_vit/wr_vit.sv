// Shared Viterbi decoder

module wr_vit
  import wr_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    wr_tap_if.sink     taps,
    wr_vitjob_if.vit   jobs,
    wr_payload_if.vit  payload,
    wr_event_if.source events
);
endmodule

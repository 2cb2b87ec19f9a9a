// Valid-ready handshake checker

module wr_handshake_checker #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  // Known valid out of reset
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("%m: valid is unknown");

  // Hold valid until accepted
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("%m: valid dropped before ready");

  // Hold data while stalled
  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data))
  else $error("%m: data changed while valid and not ready");

endmodule

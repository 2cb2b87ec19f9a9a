// Antenna B front-end assertions

module wr_ingress_b_checker
  import wr_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        b_enable,
    input logic        s_axis_tready,
    input logic        front_rst_n,
    input logic        gate_enable,
    input logic        samples_valid,
    input logic        overflow_event,
    input logic [31:0] power_level,
    input logic [15:0] gain_level
);

  // Ready whenever out of reset, whatever B_ENABLE is
  a_ready_out_of_reset :
  assert property (@(posedge clk) s_axis_tready == rst_n);

  // Held in reset while disabled, and clocked while in reset
  a_reset_while_disabled :
  assert property (@(posedge clk) !b_enable |-> !front_rst_n);

  a_clock_in_reset :
  assert property (@(posedge clk) !rst_n || b_enable |-> gate_enable);

  // Once the clock stops, nothing comes out and the status reads its reset values
  a_quiet_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    !gate_enable |-> !samples_valid && !overflow_event && power_level == '0
        && gain_level == 16'(GAIN_RESET));

  // B enabled and disabled
  c_enabled :
  cover property (@(posedge clk) disable iff (!rst_n) !b_enable ##1 b_enable);

  c_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) b_enable ##1 !b_enable);

endmodule

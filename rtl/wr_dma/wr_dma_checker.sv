// Record writer assertions

module wr_dma_checker
  import wr_pkg::*;
#(
    parameter int unsigned OUTSTANDING_W = 3
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     m_axi_awvalid,
    input logic                     m_axi_awready,
    input logic [   AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [              7:0] m_axi_awlen,
    input logic                     m_axi_wvalid,
    input logic                     m_axi_wready,
    input logic [   AXI_DATA_W-1:0] m_axi_wdata,
    input logic                     m_axi_wlast,
    input logic                     m_axi_bvalid,
    input logic                     tracker_valid,
    input logic [OUTSTANDING_W-1:0] outstanding
);

  // Hold the address until accepted
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("%m: AW changed while stalled");

  // Hold write data until accepted
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ))
  else $error("%m: W changed while stalled");

  // Keep every burst inside one slot
  a_burst_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (12'(m_axi_awaddr[7:0]) + 12'({m_axi_awlen, 3'b000}) + 12'd8) <= 12'd256)
  else $error("%m: burst crosses a slot");

  // Limit writes in flight
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OUTSTANDING_W'(4))
  else $error("%m: more than four writes outstanding");

  // Expect a response only for a burst in flight
  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> tracker_valid)
  else $error("%m: write response without a write");

  // Drive no valid in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid)
  else $error("%m: valid driven in reset");

endmodule

// Host registers and timebase

module wr_regs
  import wr_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [3:0]            pstrb,
    input  logic [2:0]            pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    input  logic                  pps,
    wr_host_if.regs               host,
    wr_ring_if.regs               rings,
    output global_cfg_t           global_cfg,
    output logic [STAMP_W-1:0]    timebase,
    input  logic                  overflow_event,
    input  logic [31:0]           power_level,
    input  logic [15:0]           gain_level,
    input  logic                  missed_window,
    output logic                  irq_records,
    output logic                  irq_events
);
endmodule

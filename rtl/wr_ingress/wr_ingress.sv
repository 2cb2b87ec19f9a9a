// Stream intake, DC removal, power meter and gain

module wr_ingress
  import wr_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               s_axis_tvalid,
    output logic               s_axis_tready,
    input  logic [AXIS_W-1:0]  s_axis_tdata,
    wr_sample_if.source        samples,
    input  global_cfg_t        global_cfg,
    input  logic [STAMP_W-1:0] timebase,
    output logic               overflow_event,
    output logic [31:0]        power_level,
    output logic [15:0]        gain_level
);
endmodule

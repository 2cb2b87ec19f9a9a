// Front-end testbench wrapper: ingress feeding the channelizer

module tb_front
  import wr_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            s_axis_tvalid,
    output logic                            s_axis_tready,
    input  logic        [       AXIS_W-1:0] s_axis_tdata,
    input  logic        [             15:0] gain_target,
    input  logic                            agc_freeze,
    input  logic        [              3:0] power_log2,
    input  logic        [              3:0] dc_shift,
    input  logic        [      STAMP_W-1:0] timebase,
    output logic                            overflow_event,
    output logic        [             31:0] power_level,
    output logic        [             15:0] gain_level,
    output logic        [              3:0] queue_level,
    output logic                            done,
    output logic                            bank,
    output logic        [      FRAME_W-1:0] frame,
    output logic        [      STAMP_W-1:0] stamp,
    output logic        [       GAIN_W-1:0] gain,
    input  logic                            rd_en,
    input  logic                            rd_bank,
    input  logic        [    CHANNEL_W-1:0] rd_channel,
    output logic signed [CHAN_SAMPLE_W-1:0] rd_i,
    output logic signed [CHAN_SAMPLE_W-1:0] rd_q
);

  wr_sample_if samples ();
  wr_frame_if frames ();
  global_cfg_t global_cfg;

  assign global_cfg.gain_target = gain_target;
  assign global_cfg.agc_freeze  = agc_freeze;
  assign global_cfg.power_log2  = power_log2;
  assign global_cfg.dc_shift    = dc_shift;

  // Queue fill level, for the report only
  assign queue_level            = u_ingress.fifo_count;

  assign done                   = frames.done;
  assign bank                   = frames.bank;
  assign frame                  = frames.frame;
  assign stamp                  = frames.stamp;
  assign gain                   = frames.gain;
  assign frames.rd_en           = rd_en;
  assign frames.rd_bank         = rd_bank;
  assign frames.rd_channel      = rd_channel;
  assign rd_i                   = frames.rd_i;
  assign rd_q                   = frames.rd_q;

  wr_ingress u_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .samples       (samples),
      .global_cfg    (global_cfg),
      .timebase      (timebase),
      .overflow_event(overflow_event),
      .power_level   (power_level),
      .gain_level    (gain_level)
  );

  wr_chan u_chan (
      .clk    (clk),
      .rst_n  (rst_n),
      .samples(samples),
      .frames (frames)
  );

endmodule

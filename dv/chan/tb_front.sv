// Front-end testbench wrapper: both ingresses feeding the channelizer

module tb_front
  import wr_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            s_axis_tvalid,
    output logic                            s_axis_tready,
    input  logic        [       AXIS_W-1:0] s_axis_tdata,
    input  logic                            s_axis_b_tvalid,
    output logic                            s_axis_b_tready,
    input  logic        [       AXIS_W-1:0] s_axis_b_tdata,
    input  logic        [             15:0] gain_target,
    input  logic                            agc_freeze,
    input  logic        [              3:0] power_log2,
    input  logic        [              3:0] dc_shift,
    input  logic                            b_enable,
    input  logic        [              7:0] b_loss_frames,
    input  logic        [      STAMP_W-1:0] timebase,
    output logic                            overflow_event,
    output logic        [             31:0] power_level,
    output logic        [             15:0] gain_level,
    output logic        [              3:0] queue_level,
    output logic                            overflow_event_b,
    output logic        [             31:0] power_level_b,
    output logic        [             15:0] gain_level_b,
    output logic        [              3:0] queue_level_b,
    output logic                            frame_end_taken,
    output logic                            done,
    output logic                            bank,
    output logic        [      FRAME_W-1:0] frame,
    output logic        [      STAMP_W-1:0] stamp,
    output logic        [       GAIN_W-1:0] gain,
    output logic        [       GAIN_W-1:0] gain_b,
    output logic                            b_present,
    input  logic                            rd_en,
    input  logic                            rd_bank,
    input  logic        [    CHANNEL_W-1:0] rd_channel,
    output logic signed [CHAN_SAMPLE_W-1:0] rd_i,
    output logic signed [CHAN_SAMPLE_W-1:0] rd_q,
    output logic signed [CHAN_SAMPLE_W-1:0] rd_i_b,
    output logic signed [CHAN_SAMPLE_W-1:0] rd_q_b,
    output logic                            b_slip,
    output logic                            b_lost,
    output logic                            b_paired,
    output logic                            frame_written
);

  wr_sample_if samples ();
  wr_sample_if samples_b ();
  wr_frame_if frames ();
  global_cfg_t global_cfg;

  assign global_cfg.gain_target   = gain_target;
  assign global_cfg.agc_freeze    = agc_freeze;
  assign global_cfg.power_log2    = power_log2;
  assign global_cfg.dc_shift      = dc_shift;
  assign global_cfg.b_enable      = b_enable;
  assign global_cfg.b_loss_frames = b_loss_frames;

  // Queue fill levels, for the report only
  assign queue_level              = u_ingress.fifo_count;
  assign queue_level_b            = u_ingress_b.u_ingress.fifo_count;
  assign frame_end_taken          = samples.valid && samples.ready && samples.frame_end;

  assign done                     = frames.done;
  assign bank                     = frames.bank;
  assign frame                    = frames.frame;
  assign stamp                    = frames.stamp;
  assign gain                     = frames.gain;
  assign gain_b                   = frames.gain_b;
  assign b_present                = frames.b_present;
  assign frames.rd_en             = rd_en;
  assign frames.rd_bank           = rd_bank;
  assign frames.rd_channel        = rd_channel;
  assign rd_i                     = frames.rd_i;
  assign rd_q                     = frames.rd_q;
  assign rd_i_b                   = frames.rd_i_b;
  assign rd_q_b                   = frames.rd_q_b;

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

  wr_ingress_b u_ingress_b (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_b_tvalid),
      .s_axis_tready (s_axis_b_tready),
      .s_axis_tdata  (s_axis_b_tdata),
      .samples       (samples_b),
      .global_cfg    (global_cfg),
      .overflow_event(overflow_event_b),
      .power_level   (power_level_b),
      .gain_level    (gain_level_b)
  );

  // Both lanes of a frame are in the output buffer, for the margin report
  assign frame_written = u_chan.out_last && u_chan.fft_lane;

  wr_chan u_chan (
      .clk       (clk),
      .rst_n     (rst_n),
      .samples   (samples),
      .samples_b (samples_b),
      .global_cfg(global_cfg),
      .frames    (frames),
      .b_slip    (b_slip),
      .b_lost    (b_lost),
      .b_paired  (b_paired)
  );

endmodule

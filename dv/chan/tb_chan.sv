// Channelizer testbench wrapper

module tb_chan
  import wr_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    output logic                            in_ready,
    input  logic signed [     SAMPLE_W-1:0] in_i,
    input  logic signed [     SAMPLE_W-1:0] in_q,
    input  logic                            in_frame_end,
    input  logic        [      STAMP_W-1:0] in_stamp,
    input  logic        [       GAIN_W-1:0] in_gain,
    input  logic                            in_b_valid,
    output logic                            in_b_ready,
    input  logic signed [     SAMPLE_W-1:0] in_b_i,
    input  logic signed [     SAMPLE_W-1:0] in_b_q,
    input  logic        [       GAIN_W-1:0] in_b_gain,
    input  logic                            b_enable,
    input  logic        [              7:0] b_loss_frames,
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

  assign samples.valid            = in_valid;
  assign samples.i                = in_i;
  assign samples.q                = in_q;
  assign samples.frame_end        = in_frame_end;
  assign samples.stamp            = in_stamp;
  assign samples.gain             = in_gain;
  assign in_ready                 = samples.ready;

  // Antenna B's stream carries no frames or stamps
  assign samples_b.valid          = in_b_valid;
  assign samples_b.i              = in_b_i;
  assign samples_b.q              = in_b_q;
  assign samples_b.frame_end      = 1'b0;
  assign samples_b.stamp          = '0;
  assign samples_b.gain           = in_b_gain;
  assign in_b_ready               = samples_b.ready;

  assign global_cfg.gain_target   = '0;
  assign global_cfg.agc_freeze    = 1'b0;
  assign global_cfg.power_log2    = '0;
  assign global_cfg.dc_shift      = '0;
  assign global_cfg.b_enable      = b_enable;
  assign global_cfg.b_loss_frames = b_loss_frames;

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

  // Both lanes of a frame are in the output buffer, for the margin report
  assign frame_written            = u_chan.out_last && u_chan.fft_lane;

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

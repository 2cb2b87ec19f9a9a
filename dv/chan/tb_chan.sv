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

  assign samples.valid     = in_valid;
  assign samples.i         = in_i;
  assign samples.q         = in_q;
  assign samples.frame_end = in_frame_end;
  assign samples.stamp     = in_stamp;
  assign samples.gain      = in_gain;
  assign in_ready          = samples.ready;

  assign done              = frames.done;
  assign bank              = frames.bank;
  assign frame             = frames.frame;
  assign stamp             = frames.stamp;
  assign gain              = frames.gain;
  assign frames.rd_en      = rd_en;
  assign frames.rd_bank    = rd_bank;
  assign frames.rd_channel = rd_channel;
  assign rd_i              = frames.rd_i;
  assign rd_q              = frames.rd_q;

  wr_chan u_chan (
      .clk    (clk),
      .rst_n  (rst_n),
      .samples(samples),
      .frames (frames)
  );

endmodule

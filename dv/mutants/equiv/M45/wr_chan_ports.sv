// wr_chan with plain ports and the frame fields taken with done

module wr_chan_ports
  import wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Antenna A
    input  logic                       a_valid,
    output logic                       a_ready,
    input  logic signed [SAMPLE_W-1:0] a_i,
    input  logic signed [SAMPLE_W-1:0] a_q,
    input  logic                       a_frame_end,
    input  logic        [ STAMP_W-1:0] a_stamp,
    input  logic        [  GAIN_W-1:0] a_gain,

    // Antenna B
    input  logic                       b_valid,
    output logic                       b_ready,
    input  logic signed [SAMPLE_W-1:0] b_i,
    input  logic signed [SAMPLE_W-1:0] b_q,
    input  logic                       b_frame_end,
    input  logic        [ STAMP_W-1:0] b_stamp,
    input  logic        [  GAIN_W-1:0] b_gain,

    input global_cfg_t global_cfg,

    // Frames
    output logic                            frame_done,
    output logic                            frame_bank,
    output logic        [      FRAME_W-1:0] frame_number,
    output logic        [      STAMP_W-1:0] frame_stamp,
    output logic        [       GAIN_W-1:0] frame_gain,
    output logic        [       GAIN_W-1:0] frame_gain_b,
    output logic                            frame_b_present,
    input  logic                            rd_en,
    input  logic                            rd_bank,
    input  logic        [    CHANNEL_W-1:0] rd_channel,
    output logic signed [CHAN_SAMPLE_W-1:0] rd_i,
    output logic signed [CHAN_SAMPLE_W-1:0] rd_q,
    output logic signed [CHAN_SAMPLE_W-1:0] rd_i_b,
    output logic signed [CHAN_SAMPLE_W-1:0] rd_q_b,

    output logic b_slip,
    output logic b_lost,
    output logic b_paired
);

  wr_sample_if samples ();
  wr_sample_if samples_b ();
  wr_frame_if frames ();

  assign samples.valid     = a_valid;
  assign samples.i         = a_i;
  assign samples.q         = a_q;
  assign samples.frame_end = a_frame_end;
  assign samples.stamp     = a_stamp;
  assign samples.gain      = a_gain;
  assign a_ready           = samples.ready;

  assign samples_b.valid     = b_valid;
  assign samples_b.i         = b_i;
  assign samples_b.q         = b_q;
  assign samples_b.frame_end = b_frame_end;
  assign samples_b.stamp     = b_stamp;
  assign samples_b.gain      = b_gain;
  assign b_ready             = samples_b.ready;

  // Pass the pulse on a cycle late, so that its register stays in the partition of the fields
  always_ff @(posedge clk) begin
    frame_done <= frames.done;
  end

  // Take the fields only with the pulse, which is where the frame interface gives them a meaning
  assign frame_bank      = frames.done && frames.bank;
  assign frame_number    = frames.done ? frames.frame : '0;
  assign frame_stamp     = frames.done ? frames.stamp : '0;
  assign frame_gain      = frames.done ? frames.gain : '0;
  assign frame_gain_b    = frames.done ? frames.gain_b : '0;
  assign frame_b_present = frames.done && frames.b_present;

  assign frames.rd_en      = rd_en;
  assign frames.rd_bank    = rd_bank;
  assign frames.rd_channel = rd_channel;
  assign rd_i              = frames.rd_i;
  assign rd_q              = frames.rd_q;
  assign rd_i_b            = frames.rd_i_b;
  assign rd_q_b            = frames.rd_q_b;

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

// Proof harness of wr_chan

module wr_chan_formal
  import wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Every input is free
    input logic                            a_valid,
    input logic signed [     SAMPLE_W-1:0] a_i,
    input logic signed [     SAMPLE_W-1:0] a_q,
    input logic                            a_frame_end,
    input logic        [      STAMP_W-1:0] a_stamp,
    input logic        [       GAIN_W-1:0] a_gain,
    input logic                            b_valid,
    input logic signed [     SAMPLE_W-1:0] b_i,
    input logic signed [     SAMPLE_W-1:0] b_q,
    input logic                            b_frame_end,
    input logic        [      STAMP_W-1:0] b_stamp,
    input logic        [       GAIN_W-1:0] b_gain,
    input global_cfg_t                     global_cfg,
    input logic                            rd_en,
    input logic                            rd_bank,
    input logic        [    CHANNEL_W-1:0] rd_channel
);

  wr_sample_if samples ();
  wr_sample_if samples_b ();
  wr_frame_if frames ();

  logic initial_cycle = 1'b1;

  // Start in reset
  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end
  end

  assign samples.valid       = a_valid;
  assign samples.i           = a_i;
  assign samples.q           = a_q;
  assign samples.frame_end   = a_frame_end;
  assign samples.stamp       = a_stamp;
  assign samples.gain        = a_gain;
  assign samples_b.valid     = b_valid;
  assign samples_b.i         = b_i;
  assign samples_b.q         = b_q;
  assign samples_b.frame_end = b_frame_end;
  assign samples_b.stamp     = b_stamp;
  assign samples_b.gain      = b_gain;
  assign frames.rd_en        = rd_en;
  assign frames.rd_bank      = rd_bank;
  assign frames.rd_channel   = rd_channel;

  // The outputs drive nothing, so the data path drops out of the proof
  wr_chan u_chan (
      .clk       (clk),
      .rst_n     (rst_n),
      .samples   (samples),
      .samples_b (samples_b),
      .global_cfg(global_cfg),
      .frames    (frames),
      .b_slip    (),
      .b_lost    (),
      .b_paired  ()
  );

endmodule

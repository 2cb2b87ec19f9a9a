// Antenna B front-end testbench wrapper

module tb_ingress_b
  import wr_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       s_axis_tvalid,
    output logic                       s_axis_tready,
    input  logic        [  AXIS_W-1:0] s_axis_tdata,
    output logic                       samples_valid,
    input  logic                       samples_ready,
    output logic signed [SAMPLE_W-1:0] samples_i,
    output logic signed [SAMPLE_W-1:0] samples_q,
    output logic        [  GAIN_W-1:0] samples_gain,
    input  logic        [        15:0] gain_target,
    input  logic                       agc_freeze,
    input  logic        [         3:0] power_log2,
    input  logic        [         3:0] dc_shift,
    input  logic                       b_enable,
    output logic                       overflow_event,
    output logic        [        31:0] power_level,
    output logic        [        15:0] gain_level,
    output logic                       front_clk
);

  wr_sample_if samples ();
  global_cfg_t global_cfg;

  assign samples_valid            = samples.valid;
  assign samples_i                = samples.i;
  assign samples_q                = samples.q;
  assign samples_gain             = samples.gain;
  assign samples.ready            = samples_ready;

  assign global_cfg.gain_target   = gain_target;
  assign global_cfg.agc_freeze    = agc_freeze;
  assign global_cfg.power_log2    = power_log2;
  assign global_cfg.dc_shift      = dc_shift;
  assign global_cfg.b_enable      = b_enable;
  assign global_cfg.b_loss_frames = '0;

  // The instance's clock, to count its edges
  assign front_clk                = u_ingress_b.front_clk;

  wr_ingress_b u_ingress_b (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .samples       (samples),
      .global_cfg    (global_cfg),
      .overflow_event(overflow_event),
      .power_level   (power_level),
      .gain_level    (gain_level)
  );

endmodule

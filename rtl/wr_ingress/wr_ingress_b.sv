// Antenna B front end

module wr_ingress_b
  import wr_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            s_axis_tvalid,
    output logic                            s_axis_tready,
    input  logic               [AXIS_W-1:0] s_axis_tdata,
           wr_sample_if.source              samples,
    input  global_cfg_t                     global_cfg,
    output logic                            overflow_event,
    output logic               [      31:0] power_level,
    output logic               [      15:0] gain_level
);

  // Keep the clock running this long after B_ENABLE clears, the reset length that the
  // interface asks of rst_n, so that every register of the instance reaches its reset value
  localparam int unsigned RESET_HOLD_CYCLES = 16;
  localparam int unsigned HOLD_W = $clog2(RESET_HOLD_CYCLES + 1);

  logic              front_rst_n;
  logic [HOLD_W-1:0] hold_count;
  logic              gate_enable;
  logic              front_clk;
  // verilator lint_off UNUSEDSIGNAL
  // The instance's own ready is low in reset, and the port stays high instead
  logic              front_tready;
  // verilator lint_on UNUSEDSIGNAL

  // Hold the instance in reset while B is disabled
  assign front_rst_n = rst_n && global_cfg.b_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_count <= HOLD_W'(RESET_HOLD_CYCLES);
    end else if (global_cfg.b_enable) begin
      hold_count <= HOLD_W'(RESET_HOLD_CYCLES);
    end else if (hold_count != '0) begin
      hold_count <= hold_count - 1'b1;
    end
  end

  // Clock the instance in reset, while enabled and while its reset settles
  assign gate_enable = !rst_n || global_cfg.b_enable || (hold_count != '0);

  wr_clkgate u_gate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(1'b0),
      .gclk       (front_clk)
  );

  // Accept every transfer out of reset, and drop it uncounted while disabled
  assign s_axis_tready = rst_n;

  // Stamps come from antenna A, so the timebase is tied off
  wr_ingress u_ingress (
      .clk           (front_clk),
      .rst_n         (front_rst_n),
      .s_axis_tvalid (s_axis_tvalid && global_cfg.b_enable),
      .s_axis_tready (front_tready),
      .s_axis_tdata  (s_axis_tdata),
      .samples       (samples),
      .global_cfg    (global_cfg),
      .timebase      ('0),
      .overflow_event(overflow_event),
      .power_level   (power_level),
      .gain_level    (gain_level)
  );

endmodule

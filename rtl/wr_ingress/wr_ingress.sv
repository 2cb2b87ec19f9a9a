// Stream intake, DC removal, power meter and gain

module wr_ingress
  import wr_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             s_axis_tvalid,
    output logic                             s_axis_tready,
    // verilator lint_off UNUSEDSIGNAL
    // Bits 15:12 and 31:28 only repeat the sign of the 12-bit rails
    input  logic               [ AXIS_W-1:0] s_axis_tdata,
    // verilator lint_on UNUSEDSIGNAL
           wr_sample_if.source               samples,
    // verilator lint_off UNUSEDSIGNAL
    // B_ENABLE and B_LOSS_FRAMES act outside the ingress
    input  global_cfg_t                      global_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic               [STAMP_W-1:0] timebase,
    output logic                             overflow_event,
    output logic               [       31:0] power_level,
    output logic               [       15:0] gain_level
);

  localparam int unsigned LEVEL_W = ADC_W + 6;
  localparam int unsigned FRAME_COUNT_W = $clog2(SAMPLES_PER_FRAME);
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned FIFO_W = GAIN_W + STAMP_W + 1 + 2 * SAMPLE_W;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned Q_LSB = AXIS_W / 2;

  logic                            accept;
  logic        [FRAME_COUNT_W-1:0] accept_count;
  logic                            raw_valid;
  logic                            raw_frame_end;
  logic signed [        ADC_W-1:0] raw_i;
  logic signed [        ADC_W-1:0] raw_q;
  logic        [      STAMP_W-1:0] frame_stamp;

  logic                            level_valid;
  logic                            level_frame_end;
  logic signed [      LEVEL_W-1:0] level_i;
  logic signed [      LEVEL_W-1:0] level_q;

  logic                            gained_valid;
  logic                            gained_frame_end;
  logic signed [     SAMPLE_W-1:0] gained_i;
  logic signed [     SAMPLE_W-1:0] gained_q;
  logic        [       GAIN_W-1:0] gained_gain;

  logic                            fifo_in_ready;
  logic        [       FIFO_W-1:0] fifo_out_data;
  // verilator lint_off UNUSEDSIGNAL
  // Only the bound checker reads the fill level
  logic        [ FIFO_COUNT_W-1:0] fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  // Ready whenever out of reset
  assign s_axis_tready = rst_n;
  assign accept        = s_axis_tvalid && s_axis_tready;

  // Count accepted samples into frames
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_count  <= '0;
      raw_valid     <= 1'b0;
      raw_frame_end <= 1'b0;
    end else begin
      raw_valid <= accept;
      if (accept) begin
        accept_count  <= accept_count + 1'b1;
        raw_frame_end <= (accept_count == FRAME_COUNT_W'(SAMPLES_PER_FRAME - 1));
      end
    end
  end

  // Take the 12-bit rails and stamp the frame's last sample
  always_ff @(posedge clk) begin
    if (accept) begin
      raw_i <= s_axis_tdata[ADC_W-1:0];
      raw_q <= s_axis_tdata[Q_LSB+:ADC_W];
      if (accept_count == FRAME_COUNT_W'(SAMPLES_PER_FRAME - 1)) begin
        frame_stamp <= timebase;
      end
    end
  end

  // Remove DC per rail
  wr_ingress_dc #(
      .LEVEL_W(LEVEL_W)
  ) u_dc_i (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (raw_valid),
      .shift (global_cfg.dc_shift),
      .sample(raw_i),
      .level (level_i)
  );

  wr_ingress_dc #(
      .LEVEL_W(LEVEL_W)
  ) u_dc_q (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (raw_valid),
      .shift (global_cfg.dc_shift),
      .sample(raw_q),
      .level (level_q)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_valid     <= 1'b0;
      level_frame_end <= 1'b0;
    end else begin
      level_valid     <= raw_valid;
      level_frame_end <= raw_frame_end;
    end
  end

  // Apply the gain and measure the power
  wr_ingress_agc #(
      .LEVEL_W(LEVEL_W)
  ) u_agc (
      .clk            (clk),
      .rst_n          (rst_n),
      .level_valid    (level_valid),
      .level_frame_end(level_frame_end),
      .level_i        (level_i),
      .level_q        (level_q),
      .gain_target    (global_cfg.gain_target),
      .agc_freeze     (global_cfg.agc_freeze),
      .power_log2     (global_cfg.power_log2),
      .out_valid      (gained_valid),
      .out_frame_end  (gained_frame_end),
      .out_i          (gained_i),
      .out_q          (gained_q),
      .out_gain       (gained_gain),
      .power_level    (power_level),
      .gain_level     (gain_level)
  );

  // Queue samples for the channelizer
  wr_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gained_valid),
      .in_ready (fifo_in_ready),
      .in_data  ({gained_gain, frame_stamp, gained_frame_end, gained_q, gained_i}),
      .out_valid(samples.valid),
      .out_ready(samples.ready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  assign samples.i         = fifo_out_data[0+:SAMPLE_W];
  assign samples.q         = fifo_out_data[SAMPLE_W+:SAMPLE_W];
  assign samples.frame_end = fifo_out_data[2*SAMPLE_W];
  assign samples.stamp     = fifo_out_data[2*SAMPLE_W+1+:STAMP_W];
  assign samples.gain      = fifo_out_data[2*SAMPLE_W+1+STAMP_W+:GAIN_W];

  // Flag every sample dropped at a full queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_event <= 1'b0;
    end else begin
      overflow_event <= gained_valid && !fifo_in_ready;
    end
  end

endmodule

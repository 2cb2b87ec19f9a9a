// Shared search FFT and peak detector

module wr_fft
  import wr_pkg::*;
  import wr_fft_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
           wr_window_if.fft    windows,
           wr_detect_if.source detections,
    output logic               missed_window
);

  // Run the engine clock only while a request, a job or a result is in hand, and in reset
  logic gate_enable;
  logic gated_clk;
  logic table_busy;
  logic engine_busy;
  logic finish_busy;

  assign gate_enable = !rst_n || windows.req_valid || windows.clear_valid || table_busy ||
                       engine_busy || finish_busy || missed_window;

  wr_clkgate u_gate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(1'b0),
      .gclk       (gated_clk)
  );

  // Request table
  logic     engine_ready;
  logic     job_valid;
  fft_job_t job;

  wr_fft_table u_table (
      .clk          (gated_clk),
      .rst_n        (rst_n),
      .req_valid    (windows.req_valid),
      .req_ready    (windows.req_ready),
      .req          (windows.req),
      .clear_valid  (windows.clear_valid),
      .clear_channel(windows.clear_channel),
      .missed_window(missed_window),
      .engine_ready (engine_ready),
      .job_valid    (job_valid),
      .job          (job),
      .busy         (table_busy)
  );

  // Transform and post pass
  logic         summary_valid;
  logic         summary_ready;
  fft_summary_t summary;

  wr_fft_engine u_engine (
      .clk          (gated_clk),
      .rst_n        (rst_n),
      .job_ready    (engine_ready),
      .job_valid    (job_valid),
      .job          (job),
      .rd_en        (windows.rd_en),
      .rd_channel   (windows.rd_channel),
      .rd_word      (windows.rd_word),
      .rd_valid     (windows.rd_valid),
      .rd_data      (windows.rd_data),
      .rd_data_lane1(windows.rd_data_lane1),
      .summary_valid(summary_valid),
      .summary_ready(summary_ready),
      .summary      (summary),
      .busy         (engine_busy)
  );

  // Threshold, interpolation and result
  wr_fft_finish u_finish (
      .clk          (gated_clk),
      .rst_n        (rst_n),
      .summary_valid(summary_valid),
      .summary_ready(summary_ready),
      .summary      (summary),
      .clear_valid  (windows.clear_valid),
      .clear_channel(windows.clear_channel),
      .detections   (detections),
      .busy         (finish_busy)
  );

endmodule

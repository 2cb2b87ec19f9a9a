// Shared search FFT and peak detector

module wr_fft
  import wr_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    wr_window_if.fft      windows,
    wr_detect_if.source   detections,
    output logic          missed_window
);
endmodule

// wr_acqbuf with plain ports

module wr_acqbuf_ports
  import wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Taps
    input logic                      tap_valid,
    input token_t                    tap_token,
    input logic        [STAMP_W-1:0] tap_stamp,
    input logic        [GAIN_W-1:0]  tap_gain,
    input logic                      tap_search_valid,
    input logic signed [TAP_W-1:0]   tap_search_i,
    input logic signed [TAP_W-1:0]   tap_search_q,
    input logic                      tap_track_valid,
    input logic signed [TAP_W-1:0]   tap_track_i,
    input logic signed [TAP_W-1:0]   tap_track_q,
    input logic                      tap_lane1_valid,
    input logic        [GAIN_W-1:0]  tap_lane1_gain,
    input logic signed [TAP_W-1:0]   tap_lane1_search_i,
    input logic signed [TAP_W-1:0]   tap_lane1_search_q,
    input logic signed [TAP_W-1:0]   tap_lane1_track_i,
    input logic signed [TAP_W-1:0]   tap_lane1_track_q,

    // Window requests and clears
    output logic                 req_valid,
    input  logic                 req_ready,
    output window_req_t          req,
    output logic                 clear_valid,
    output logic [CHANNEL_W-1:0] clear_channel,

    // Ring reads
    input  logic                   rd_en,
    input  logic [  CHANNEL_W-1:0] rd_channel,
    input  logic [RING_ADDR_W-1:0] rd_word,
    output logic [           31:0] rd_data,
    output logic [           32:0] rd_lane1
);

  wr_tap_if taps ();
  wr_window_if windows ();

  assign taps.valid          = tap_valid;
  assign taps.token          = tap_token;
  assign taps.stamp          = tap_stamp;
  assign taps.gain           = tap_gain;
  assign taps.search_valid   = tap_search_valid;
  assign taps.search_i       = tap_search_i;
  assign taps.search_q       = tap_search_q;
  assign taps.track_valid    = tap_track_valid;
  assign taps.track_i        = tap_track_i;
  assign taps.track_q        = tap_track_q;
  assign taps.lane1_valid    = tap_lane1_valid;
  assign taps.lane1_gain     = tap_lane1_gain;
  assign taps.lane1_search_i = tap_lane1_search_i;
  assign taps.lane1_search_q = tap_lane1_search_q;
  assign taps.lane1_track_i  = tap_lane1_track_i;
  assign taps.lane1_track_q  = tap_lane1_track_q;

  assign req_valid         = windows.req_valid;
  assign windows.req_ready = req_ready;
  assign req               = windows.req;
  assign clear_valid       = windows.clear_valid;
  assign clear_channel     = windows.clear_channel;

  assign windows.rd_en      = rd_en;
  assign windows.rd_channel = rd_channel;
  assign windows.rd_word    = rd_word;
  assign rd_data            = windows.rd_data;

  // Give lane 1's data only with rd_valid, as the transform takes it, and keep rd_valid on the same
  // port so that its register falls into the partition of lane 1's data
  assign rd_lane1 = {windows.rd_valid, windows.rd_valid ? windows.rd_data_lane1 : 32'd0};

  wr_acqbuf u_acqbuf (
      .clk    (clk),
      .rst_n  (rst_n),
      .taps   (taps),
      .windows(windows)
  );

endmodule

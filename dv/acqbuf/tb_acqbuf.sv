// Testbench top of wr_acqbuf

module tb_acqbuf
  import wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tap bus, one pulse a slot
    input logic                        tap_valid,
    input logic        [CHANNEL_W-1:0] tap_channel,
    input logic        [  EPOCH_W-1:0] tap_epoch,
    input logic        [          2:0] tap_state,
    input logic                        tap_first,
    input logic        [  FRAME_W-1:0] tap_frame,
    input logic        [   RATE_W-1:0] tap_rate,
    input logic        [          9:0] tap_search_range,
    input logic        [         15:0] tap_threshold,
    input logic        [          1:0] tap_antenna,
    input logic                        tap_aid_active,
    input logic        [    NCO_W-1:0] tap_aid_frequency,
    input logic        [AID_RANGE_W-1:0] tap_aid_range,
    input logic        [         15:0] tap_aid_threshold,
    input logic        [  STAMP_W-1:0] tap_stamp,
    input logic                        search_valid,
    input logic signed [    TAP_W-1:0] search_i,
    input logic signed [    TAP_W-1:0] search_q,
    input logic                        lane1_valid,
    input logic signed [    TAP_W-1:0] lane1_search_i,
    input logic signed [    TAP_W-1:0] lane1_search_q,

    // Window requests
    output logic                   req_valid,
    input  logic                   req_ready,
    output logic [  CHANNEL_W-1:0] req_channel,
    output logic [    EPOCH_W-1:0] req_epoch,
    output logic [ FFT_LOG2_W-1:0] req_log2_points,
    output logic [RING_ADDR_W-1:0] req_end_word,
    output logic [            2:0] req_scale_first,
    output logic [            2:0] req_scale_second,
    output logic [    FRAME_W-1:0] req_end_frame,
    output logic [    STAMP_W-1:0] req_end_stamp,
    output logic [            9:0] req_search_range,
    output logic [           15:0] req_threshold,
    output logic                   req_combined,
    output logic                   req_lane1_present,
    output logic [            2:0] req_lane1_scale_first,
    output logic [            2:0] req_lane1_scale_second,
    output logic                   req_aid_active,
    output logic [      NCO_W-1:0] req_aid_frequency,
    output logic [AID_RANGE_W-1:0] req_aid_range,
    output logic [           15:0] req_aid_threshold,
    output logic                   clear_valid,
    output logic [  CHANNEL_W-1:0] clear_channel,

    // Ring reads
    input  logic                   rd_en,
    input  logic [  CHANNEL_W-1:0] rd_channel,
    input  logic [RING_ADDR_W-1:0] rd_word,
    output logic                   rd_valid,
    output logic [           31:0] rd_data,
    output logic [           31:0] rd_data_lane1
);

  wr_tap_if taps ();
  wr_window_if windows ();

  // Slot token with the settings the search buffer reads
  always_comb begin
    taps.token                  = '0;
    taps.token.channel          = tap_channel;
    taps.token.epoch            = tap_epoch;
    taps.token.state            = chan_state_e'(tap_state);
    taps.token.first            = tap_first;
    taps.token.frame            = tap_frame;
    taps.token.cfg.enable       = 1'b1;
    taps.token.cfg.rate         = tap_rate;
    taps.token.cfg.search_range = tap_search_range;
    taps.token.cfg.threshold    = tap_threshold;
    taps.token.cfg.antenna      = tap_antenna;
    taps.token.cfg.aid_enable   = 1'b1;
    taps.token.cfg.aid_range    = tap_aid_range;
    taps.token.cfg.aid_threshold = tap_aid_threshold;
    taps.token.cfg.aid_frequency = tap_aid_frequency;
    taps.token.aid_active       = tap_aid_active;
  end

  assign taps.valid          = tap_valid;
  assign taps.stamp          = tap_stamp;
  assign taps.gain           = GAIN_RESET;
  assign taps.search_valid   = search_valid;
  assign taps.search_i       = search_i;
  assign taps.search_q       = search_q;
  assign taps.track_valid    = 1'b0;
  assign taps.track_i        = '0;
  assign taps.track_q        = '0;
  assign taps.lane1_valid    = lane1_valid;
  assign taps.lane1_gain     = GAIN_RESET;
  assign taps.lane1_search_i = lane1_search_i;
  assign taps.lane1_search_q = lane1_search_q;
  assign taps.lane1_track_i  = '0;
  assign taps.lane1_track_q  = '0;

  // Read the tap fields that only the demodulation lane uses
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_taps;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_taps = ^{
    taps.track_valid,
    taps.track_i,
    taps.track_q,
    taps.token,
    taps.gain,
    taps.lane1_gain,
    taps.lane1_track_i,
    taps.lane1_track_q
  };

  wr_acqbuf u_acqbuf (
      .clk    (clk),
      .rst_n  (rst_n),
      .taps   (taps),
      .windows(windows)
  );

  assign req_valid              = windows.req_valid;
  assign windows.req_ready      = req_ready;
  assign req_channel            = windows.req.channel;
  assign req_epoch              = windows.req.epoch;
  assign req_log2_points        = windows.req.log2_points;
  assign req_end_word           = windows.req.end_word;
  assign req_scale_first        = windows.req.scale_first;
  assign req_scale_second       = windows.req.scale_second;
  assign req_end_frame          = windows.req.end_frame;
  assign req_end_stamp          = windows.req.end_stamp;
  assign req_search_range       = windows.req.search_range;
  assign req_threshold          = windows.req.threshold;
  assign req_combined           = windows.req.combined;
  assign req_lane1_present      = windows.req.lane1_present;
  assign req_lane1_scale_first  = windows.req.lane1_scale_first;
  assign req_lane1_scale_second = windows.req.lane1_scale_second;
  assign req_aid_active         = windows.req.aid_active;
  assign req_aid_frequency      = windows.req.aid_frequency;
  assign req_aid_range          = windows.req.aid_range;
  assign req_aid_threshold      = windows.req.aid_threshold;
  assign clear_valid            = windows.clear_valid;
  assign clear_channel          = windows.clear_channel;

  assign windows.rd_en          = rd_en;
  assign windows.rd_channel     = rd_channel;
  assign windows.rd_word        = rd_word;
  assign rd_valid               = windows.rd_valid;
  assign rd_data                = windows.rd_data;
  assign rd_data_lane1          = windows.rd_data_lane1;

endmodule

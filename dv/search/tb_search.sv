// Testbench top of the search lane: wr_acqbuf and wr_fft

module tb_search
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
    input logic        [  STAMP_W-1:0] tap_stamp,
    input logic                        search_valid,
    input logic signed [    TAP_W-1:0] search_i,
    input logic signed [    TAP_W-1:0] search_q,
    input logic        [          1:0] tap_antenna,
    input logic                        lane1_valid,
    input logic signed [    TAP_W-1:0] lane1_search_i,
    input logic signed [    TAP_W-1:0] lane1_search_q,
    input logic                        tap_aid_active,
    input logic        [    NCO_W-1:0] tap_aid_frequency,
    input logic        [AID_RANGE_W-1:0] tap_aid_range,
    input logic        [         15:0] tap_aid_threshold,

    // Detection results
    output logic                    det_valid,
    input  logic                    det_ready,
    output logic [   CHANNEL_W-1:0] det_channel,
    output logic [     EPOCH_W-1:0] det_epoch,
    output logic                    det_hit,
    output logic [       NCO_W-1:0] det_nco_word,
    output logic [      PEAK_W-1:0] det_peak,
    output logic [      PEAK_W-1:0] det_floor_level,
    output logic [       EXP_W-1:0] det_exponent,
    output logic [     FRAME_W-1:0] det_window_frame,
    output logic [     STAMP_W-1:0] det_window_stamp,
    output logic [       LANES-1:0] det_lane_weighted,
    output logic [LANE_SHIFT_W-1:0] det_lane_shift0,
    output logic [LANE_SHIFT_W-1:0] det_lane_shift1,
    output logic                    det_aided,
    output logic                    missed_window,

    // Observation of the window requests, clears and the clock gate
    output logic                   req_valid,
    output logic [  CHANNEL_W-1:0] req_channel,
    output logic [ FFT_LOG2_W-1:0] req_log2_points,
    output logic [RING_ADDR_W-1:0] req_end_word,
    output logic [            2:0] req_scale_first,
    output logic [            2:0] req_scale_second,
    output logic [    FRAME_W-1:0] req_end_frame,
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
    output logic                   gate_enable
);

  wr_tap_if taps ();
  wr_window_if windows ();
  wr_detect_if detections ();

  // Slot token with the settings the search lane reads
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
    taps.token.cfg.aid_enable   = tap_aid_active;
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

  // Antenna B on lane 1, taken only in slots of a combined channel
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

  wr_fft u_fft (
      .clk          (clk),
      .rst_n        (rst_n),
      .windows      (windows),
      .detections   (detections),
      .missed_window(missed_window)
  );

  assign det_valid              = detections.valid;
  assign detections.ready       = det_ready;
  assign det_channel            = detections.result.channel;
  assign det_epoch              = detections.result.epoch;
  assign det_hit                = detections.result.hit;
  assign det_nco_word           = detections.result.nco_word;
  assign det_peak               = detections.result.peak;
  assign det_floor_level        = detections.result.floor_level;
  assign det_exponent           = detections.result.exponent;
  assign det_window_frame       = detections.result.window_frame;
  assign det_window_stamp       = detections.result.window_stamp;
  assign det_lane_weighted      = detections.result.lane_weighted;
  assign det_lane_shift0        = detections.result.lane_shift[0];
  assign det_lane_shift1        = detections.result.lane_shift[1];
  assign det_aided              = detections.result.aided;

  assign req_valid              = windows.req_valid && windows.req_ready;
  assign req_channel            = windows.req.channel;
  assign req_log2_points        = windows.req.log2_points;
  assign req_end_word           = windows.req.end_word;
  assign req_scale_first        = windows.req.scale_first;
  assign req_scale_second       = windows.req.scale_second;
  assign req_end_frame          = windows.req.end_frame;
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
  assign gate_enable            = u_fft.gate_enable;

endmodule

// Timing search testbench top: wr_tsrch behind flat ports, antenna A

module tb_tsrch
  import wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tap slot
    input logic                        tap_valid,
    input logic        [CHANNEL_W-1:0] tap_channel,
    input logic        [  EPOCH_W-1:0] tap_epoch,
    input logic        [          2:0] tap_state,
    input logic                        tap_first,
    input logic        [  FRAME_W-1:0] tap_frame,
    input logic        [          2:0] tap_rate,
    input logic        [          1:0] tap_timing_block,
    input logic        [          3:0] tap_loop_kp,
    input logic        [          3:0] tap_loop_ki,
    input logic        [          3:0] tap_timing_gain,
    input logic        [          3:0] tap_lock_windows,
    input logic        [    NCO_W-1:0] tap_nco_word,
    input logic        [          3:0] tap_timing_offset,
    input logic        [  STAMP_W-1:0] tap_stamp,
    input logic                        tap_track_valid,
    input logic signed [    TAP_W-1:0] tap_track_i,
    input logic signed [    TAP_W-1:0] tap_track_q,
    input logic        [   GAIN_W-1:0] tap_gain,

    // Timing search events
    output logic                 tsrch_valid,
    input  logic                 tsrch_ready,
    output logic [          3:0] tsrch_code,
    output logic [CHANNEL_W-1:0] tsrch_channel,
    output logic [  EPOCH_W-1:0] tsrch_epoch,
    output logic [  FRAME_W-1:0] tsrch_frame,
    output logic [         63:0] tsrch_data,
    output logic [         31:0] tsrch_aux

);

  wr_tap_if taps ();
  wr_event_if tsrch_events ();

  // Build the slot token of a channel in the A setting
  always_comb begin
    taps.valid                  = tap_valid;
    taps.token                  = '0;
    taps.token.channel          = tap_channel;
    taps.token.epoch            = tap_epoch;
    taps.token.state            = chan_state_e'(tap_state);
    taps.token.first            = tap_first;
    taps.token.frame            = tap_frame;
    taps.token.cfg.enable       = 1'b1;
    taps.token.cfg.rate         = tap_rate;
    taps.token.cfg.timing_block = tap_timing_block;
    taps.token.cfg.loop_kp      = tap_loop_kp;
    taps.token.cfg.loop_ki      = tap_loop_ki;
    taps.token.cfg.timing_gain  = tap_timing_gain;
    taps.token.cfg.lock_windows = tap_lock_windows;
    taps.token.nco_word         = tap_nco_word;
    taps.token.timing_offset    = tap_timing_offset;
    taps.token.lane_weighted    = 2'b01;
    taps.stamp                  = tap_stamp;
    taps.gain                   = tap_gain;
    taps.search_valid           = 1'b0;
    taps.search_i               = '0;
    taps.search_q               = '0;
    taps.track_valid            = tap_track_valid;
    taps.track_i                = tap_track_i;
    taps.track_q                = tap_track_q;
    taps.lane1_valid            = 1'b0;
    taps.lane1_gain             = '0;
    taps.lane1_search_i         = '0;
    taps.lane1_search_q         = '0;
    taps.lane1_track_i          = '0;
    taps.lane1_track_q          = '0;
  end

  wr_tsrch u_tsrch (
      .clk   (clk),
      .rst_n (rst_n),
      .taps  (taps),
      .events(tsrch_events)
  );

  // Tap fields that no unit of this testbench reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_lane = ^{
    taps.token,
    taps.stamp,
    taps.gain,
    taps.search_valid,
    taps.search_i,
    taps.search_q,
    taps.lane1_gain,
    taps.lane1_search_i,
    taps.lane1_search_q
  };

  // Flatten the outputs
  assign tsrch_events.ready = tsrch_ready;
  assign tsrch_valid = tsrch_events.valid;
  assign tsrch_code = tsrch_events.event_word.code;
  assign tsrch_channel = tsrch_events.event_word.channel;
  assign tsrch_epoch = tsrch_events.event_word.epoch;
  assign tsrch_frame = tsrch_events.event_word.frame;
  assign tsrch_data = tsrch_events.event_word.data;
  assign tsrch_aux = tsrch_events.event_word.aux;

endmodule

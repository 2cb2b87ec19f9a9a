// Tracking-lane testbench top: wr_tsrch and wr_trk behind flat ports

module tb_lane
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

    // Antenna B on lane 1, and the combining fields of the token
    input logic        [             1:0] tap_antenna,
    input logic        [             2:0] tap_combine_span,
    input logic        [       LANES-1:0] tap_lane_weighted,
    input logic        [LANE_SHIFT_W-1:0] tap_lane_shift0,
    input logic        [LANE_SHIFT_W-1:0] tap_lane_shift1,
    input logic                           lane1_valid,
    input logic        [      GAIN_W-1:0] lane1_gain,
    input logic signed [       TAP_W-1:0] lane1_track_i,
    input logic signed [       TAP_W-1:0] lane1_track_q,

    // Channelizer frames for the gain history of each channel
    input logic                 gain_from_history,
    input logic                 history_valid,
    input logic [CHANNEL_W-1:0] history_channel,
    input logic [  FRAME_W-1:0] history_frame,
    input logic [   GAIN_W-1:0] history_gain,

    // Timing search events
    output logic                 tsrch_valid,
    input  logic                 tsrch_ready,
    output logic [          3:0] tsrch_code,
    output logic [CHANNEL_W-1:0] tsrch_channel,
    output logic [  EPOCH_W-1:0] tsrch_epoch,
    output logic [  FRAME_W-1:0] tsrch_frame,
    output logic [         63:0] tsrch_data,
    output logic [         31:0] tsrch_aux,

    // Tracker events
    output logic                 trk_valid,
    input  logic                 trk_ready,
    output logic [          3:0] trk_code,
    output logic [CHANNEL_W-1:0] trk_channel,
    output logic [  EPOCH_W-1:0] trk_epoch,
    output logic [  FRAME_W-1:0] trk_frame,
    output logic [         63:0] trk_data,
    output logic [         31:0] trk_aux,

    // Symbols
    output logic                 symbol_valid,
    output logic [CHANNEL_W-1:0] symbol_channel,
    output logic [  EPOCH_W-1:0] symbol_epoch,
    output logic [   SOFT_W-1:0] symbol_soft,
    output logic [  FRAME_W-1:0] symbol_frame,
    output logic [  STAMP_W-1:0] symbol_stamp,
    output logic [    NCO_W-1:0] symbol_loop_word,
    output logic [   ESN0_W-1:0] symbol_esn0,
    output logic                 symbol_locked,
    output logic [  SHARE_W-1:0] symbol_b_share
);

  wr_tap_if taps ();
  wr_event_if tsrch_events ();
  wr_event_if trk_events ();
  wr_symbol_if symbols ();

  logic [GAIN_W-1:0] history_tap_gain[NUM_CHANNELS];

  // Give every channel the DDC's gain history, fed with its own frames
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_history
    wr_ddc_gain u_history (
        .clk       (clk),
        .rst_n     (rst_n),
        .frame_done(history_valid && history_channel == CHANNEL_W'(channel)),
        .frame     (history_frame),
        .frame_gain(history_gain),
        .tap_frame (tap_frame),
        .tap_rate  (rate_t'(tap_rate)),
        .tap_gain  (history_tap_gain[channel])
    );
  end

  // Build the slot token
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
    taps.token.cfg.antenna      = tap_antenna;
    taps.token.cfg.combine_span = tap_combine_span;
    taps.token.lane_weighted    = tap_lane_weighted;
    taps.token.lane_shift[0]    = tap_lane_shift0;
    taps.token.lane_shift[1]    = tap_lane_shift1;
    taps.stamp                  = tap_stamp;
    taps.search_valid           = 1'b0;
    taps.search_i               = '0;
    taps.search_q               = '0;
    taps.track_valid            = tap_track_valid;
    taps.track_i                = tap_track_i;
    taps.track_q                = tap_track_q;
    taps.gain                   = gain_from_history ? history_tap_gain[tap_channel] : tap_gain;
    taps.lane1_valid            = lane1_valid;
    taps.lane1_gain             = lane1_gain;
    taps.lane1_search_i         = '0;
    taps.lane1_search_q         = '0;
    taps.lane1_track_i          = lane1_track_i;
    taps.lane1_track_q          = lane1_track_q;
  end

  wr_tsrch u_tsrch (
      .clk   (clk),
      .rst_n (rst_n),
      .taps  (taps),
      .events(tsrch_events)
  );

  wr_trk u_trk (
      .clk    (clk),
      .rst_n  (rst_n),
      .taps   (taps),
      .symbols(symbols),
      .events (trk_events)
  );

  // Tap fields that no unit of this testbench reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_lane = ^{
    taps.token,
    taps.stamp,
    taps.search_valid,
    taps.search_i,
    taps.search_q,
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

  assign trk_events.ready = trk_ready;
  assign trk_valid = trk_events.valid;
  assign trk_code = trk_events.event_word.code;
  assign trk_channel = trk_events.event_word.channel;
  assign trk_epoch = trk_events.event_word.epoch;
  assign trk_frame = trk_events.event_word.frame;
  assign trk_data = trk_events.event_word.data;
  assign trk_aux = trk_events.event_word.aux;

  assign symbol_valid = symbols.valid;
  assign symbol_channel = symbols.symbol.channel;
  assign symbol_epoch = symbols.symbol.epoch;
  assign symbol_soft = symbols.symbol.soft_value;
  assign symbol_frame = symbols.symbol.frame;
  assign symbol_stamp = symbols.symbol.stamp;
  assign symbol_loop_word = symbols.symbol.loop_word;
  assign symbol_esn0 = symbols.symbol.esn0;
  assign symbol_locked = symbols.symbol.locked;
  assign symbol_b_share = symbols.symbol.b_share;

endmodule

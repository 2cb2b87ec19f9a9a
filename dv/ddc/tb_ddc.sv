// Testbench top of wr_ddc

module tb_ddc
  import wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Channelizer frames and output buffer, modelled by the harness
    input  logic                            done,
    input  logic                            done_bank,
    input  logic        [      FRAME_W-1:0] done_frame,
    input  logic        [      STAMP_W-1:0] done_stamp,
    input  logic        [       GAIN_W-1:0] done_gain,
    input  logic        [       GAIN_W-1:0] done_gain_b,
    input  logic                            done_b_present,
    output logic                            rd_en,
    output logic                            rd_bank,
    output logic        [    CHANNEL_W-1:0] rd_channel,
    input  logic signed [CHAN_SAMPLE_W-1:0] rd_i,
    input  logic signed [CHAN_SAMPLE_W-1:0] rd_q,
    input  logic signed [CHAN_SAMPLE_W-1:0] rd_i_b,
    input  logic signed [CHAN_SAMPLE_W-1:0] rd_q_b,

    // Slot tokens
    input  logic                   token_valid,
    output logic                   token_ready,
    input  logic [  CHANNEL_W-1:0] token_channel,
    input  logic [    EPOCH_W-1:0] token_epoch,
    input  logic [            2:0] token_state,
    input  logic                   token_first,
    input  logic [    FRAME_W-1:0] token_frame,
    input  logic                   token_bank,
    input  logic [     RATE_W-1:0] token_rate,
    input  logic [      NCO_W-1:0] token_nco_word,
    input  logic [            3:0] token_timing_offset,
    input  logic [CODED_LEN_W-1:0] token_coded_length,
    input  logic [           31:0] token_sync_word,
    input  logic [           15:0] token_threshold,
    input  logic [            9:0] token_search_range,
    input  logic [           29:0] token_misc,
    input  logic [            1:0] token_antenna,
    input  logic [            2:0] token_combine_span,
    input  logic [      LANES-1:0] token_lane_weighted,
    input  logic [            9:0] token_lane_shift,

    // Slot results
    output logic                          taps_valid,
    output logic        [  CHANNEL_W-1:0] taps_channel,
    output logic        [    EPOCH_W-1:0] taps_epoch,
    output logic        [            2:0] taps_state,
    output logic                          taps_first,
    output logic        [    FRAME_W-1:0] taps_frame,
    output logic                          taps_bank,
    output logic        [     RATE_W-1:0] taps_rate,
    output logic        [      NCO_W-1:0] taps_nco_word,
    output logic        [            3:0] taps_timing_offset,
    output logic        [CODED_LEN_W-1:0] taps_coded_length,
    output logic        [           31:0] taps_sync_word,
    output logic        [           15:0] taps_threshold,
    output logic        [            9:0] taps_search_range,
    output logic        [           29:0] taps_misc,
    output logic        [            1:0] taps_antenna,
    output logic        [            2:0] taps_combine_span,
    output logic        [      LANES-1:0] taps_lane_weighted,
    output logic        [            9:0] taps_lane_shift,
    output logic        [    STAMP_W-1:0] taps_stamp,
    output logic        [     GAIN_W-1:0] taps_gain,
    output logic                          search_valid,
    output logic signed [      TAP_W-1:0] search_i,
    output logic signed [      TAP_W-1:0] search_q,
    output logic                          track_valid,
    output logic signed [      TAP_W-1:0] track_i,
    output logic signed [      TAP_W-1:0] track_q,
    output logic                          lane1_valid,
    output logic        [     GAIN_W-1:0] lane1_gain,
    output logic signed [      TAP_W-1:0] lane1_search_i,
    output logic signed [      TAP_W-1:0] lane1_search_q,
    output logic signed [      TAP_W-1:0] lane1_track_i,
    output logic signed [      TAP_W-1:0] lane1_track_q,

    // Engine clock, for counting gated cycles
    output logic engine_clk
);

  wr_frame_if frames ();
  wr_token_if tokens ();
  wr_tap_if taps ();

  // Frames
  assign frames.done = done;
  assign frames.bank = done_bank;
  assign frames.frame = done_frame;
  assign frames.stamp = done_stamp;
  assign frames.gain = done_gain;
  assign frames.gain_b = done_gain_b;
  assign frames.b_present = done_b_present;
  assign rd_en = frames.rd_en;
  assign rd_bank = frames.rd_bank;
  assign rd_channel = frames.rd_channel;
  assign frames.rd_i = rd_i;
  assign frames.rd_q = rd_q;
  assign frames.rd_i_b = rd_i_b;
  assign frames.rd_q_b = rd_q_b;

  // Tokens
  assign tokens.valid = token_valid;
  assign token_ready = tokens.ready;
  assign tokens.token.channel = token_channel;
  assign tokens.token.epoch = token_epoch;
  assign tokens.token.state = chan_state_e'(token_state);
  assign tokens.token.first = token_first;
  assign tokens.token.frame = token_frame;
  assign tokens.token.bank = token_bank;
  assign tokens.token.cfg.enable = token_misc[0];
  assign tokens.token.cfg.rate = token_rate;
  assign tokens.token.cfg.timing_block = token_misc[2:1];
  assign tokens.token.cfg.tolerance = token_misc[5:3];
  assign tokens.token.cfg.length_limit = token_misc[13:6];
  assign tokens.token.cfg.search_range = token_search_range;
  assign tokens.token.cfg.threshold = token_threshold;
  assign tokens.token.cfg.sync_word = token_sync_word;
  assign tokens.token.cfg.loop_kp = token_misc[17:14];
  assign tokens.token.cfg.loop_ki = token_misc[21:18];
  assign tokens.token.cfg.timing_gain = token_misc[25:22];
  assign tokens.token.cfg.lock_windows = token_misc[29:26];
  assign tokens.token.nco_word = token_nco_word;
  assign tokens.token.timing_offset = token_timing_offset;
  assign tokens.token.coded_length = token_coded_length;
  assign tokens.token.cfg.antenna = token_antenna;
  assign tokens.token.cfg.combine_span = token_combine_span;
  assign tokens.token.lane_weighted = token_lane_weighted;
  assign tokens.token.lane_shift = token_lane_shift;
  assign tokens.token.aid_active = 1'b0;

  // Taps
  assign taps_valid = taps.valid;
  assign taps_channel = taps.token.channel;
  assign taps_epoch = taps.token.epoch;
  assign taps_state = taps.token.state;
  assign taps_first = taps.token.first;
  assign taps_frame = taps.token.frame;
  assign taps_bank = taps.token.bank;
  assign taps_rate = taps.token.cfg.rate;
  assign taps_nco_word = taps.token.nco_word;
  assign taps_timing_offset = taps.token.timing_offset;
  assign taps_coded_length = taps.token.coded_length;
  assign taps_sync_word = taps.token.cfg.sync_word;
  assign taps_threshold = taps.token.cfg.threshold;
  assign taps_search_range = taps.token.cfg.search_range;
  assign taps_misc = {
    taps.token.cfg.lock_windows,
    taps.token.cfg.timing_gain,
    taps.token.cfg.loop_ki,
    taps.token.cfg.loop_kp,
    taps.token.cfg.length_limit,
    taps.token.cfg.tolerance,
    taps.token.cfg.timing_block,
    taps.token.cfg.enable
  };
  assign taps_antenna = taps.token.cfg.antenna;
  assign taps_combine_span = taps.token.cfg.combine_span;
  assign taps_lane_weighted = taps.token.lane_weighted;
  assign taps_lane_shift = taps.token.lane_shift;

  // Take the aided flag, which the DDC passes on untouched
  logic unused_aid_active;
  assign unused_aid_active = taps.token.aid_active;
  assign taps_stamp = taps.stamp;
  assign taps_gain = taps.gain;
  assign search_valid = taps.search_valid;
  assign search_i = taps.search_i;
  assign search_q = taps.search_q;
  assign track_valid = taps.track_valid;
  assign track_i = taps.track_i;
  assign track_q = taps.track_q;
  assign lane1_valid = taps.lane1_valid;
  assign lane1_gain = taps.lane1_gain;
  assign lane1_search_i = taps.lane1_search_i;
  assign lane1_search_q = taps.lane1_search_q;
  assign lane1_track_i = taps.lane1_track_i;
  assign lane1_track_q = taps.lane1_track_q;

  wr_ddc u_ddc (
      .clk   (clk),
      .rst_n (rst_n),
      .frames(frames),
      .tokens(tokens),
      .taps  (taps)
  );

  assign engine_clk = u_ddc.engine_clk;

endmodule

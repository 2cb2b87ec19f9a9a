// Testbench top of wr_fsync

module tb_fsync
  import wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tap tokens
    input logic                   tap_valid,
    input logic [  CHANNEL_W-1:0] tap_channel,
    input logic [    EPOCH_W-1:0] tap_epoch,
    input logic [            2:0] tap_state,
    input logic                   tap_first,
    input logic [    FRAME_W-1:0] tap_frame,
    input logic [           31:0] tap_sync_word,
    input logic [            2:0] tap_tolerance,
    input logic [     RATE_W-1:0] tap_rate,
    input logic [CODED_LEN_W-1:0] tap_coded_length,

    // Symbols
    input logic                 symbol_valid,
    input logic [CHANNEL_W-1:0] symbol_channel,
    input logic [  EPOCH_W-1:0] symbol_epoch,
    input logic [   SOFT_W-1:0] symbol_soft,
    input logic [  FRAME_W-1:0] symbol_frame,
    input logic [  STAMP_W-1:0] symbol_stamp,
    input logic [    NCO_W-1:0] symbol_loop_word,
    input logic [   ESN0_W-1:0] symbol_esn0,
    input logic                 symbol_locked,
    input logic [  SHARE_W-1:0] symbol_b_share,

    // Jobs
    output logic                 job_valid,
    input  logic                 job_ready,
    output logic [CHANNEL_W-1:0] job_channel,
    output logic [  EPOCH_W-1:0] job_epoch,
    output logic                 job_is_frame,
    output logic [   STEP_W-1:0] job_steps,
    output logic [  FRAME_W-1:0] job_frame,

    // Soft buffer reads and release
    input  logic                 rd_en,
    input  logic [CHANNEL_W-1:0] rd_channel,
    input  logic [          8:0] rd_word,
    output logic                 rd_valid,
    output logic [         31:0] rd_data,
    input  logic                 release_valid,
    input  logic [CHANNEL_W-1:0] release_channel,

    // Events
    output logic                 event_valid,
    input  logic                 event_ready,
    output logic [          3:0] event_code,
    output logic [CHANNEL_W-1:0] event_channel,
    output logic [  EPOCH_W-1:0] event_epoch,
    output logic [  FRAME_W-1:0] event_frame,
    output logic [         63:0] event_data,
    output logic [         31:0] event_aux,

    // Group delay of the chain for tap_rate, from the package table
    output logic [31:0] chain_delay
);

  wr_tap_if taps ();
  wr_symbol_if symbols ();
  wr_vitjob_if jobs ();
  wr_event_if events ();

  // Tap bus
  always_comb begin
    taps.valid               = tap_valid;
    taps.token               = '0;
    taps.token.channel       = tap_channel;
    taps.token.epoch         = tap_epoch;
    taps.token.state         = chan_state_e'(tap_state);
    taps.token.first         = tap_first;
    taps.token.frame         = tap_frame;
    taps.token.cfg.sync_word = tap_sync_word;
    taps.token.cfg.tolerance = tap_tolerance;
    taps.token.cfg.rate      = tap_rate;
    taps.token.coded_length  = tap_coded_length;
    taps.stamp               = '0;
    taps.gain                = GAIN_RESET;
    taps.search_valid        = 1'b0;
    taps.search_i            = '0;
    taps.search_q            = '0;
    taps.track_valid         = 1'b0;
    taps.track_i             = '0;
    taps.track_q             = '0;
    taps.lane1_valid         = 1'b0;
    taps.lane1_gain          = GAIN_RESET;
    taps.lane1_search_i      = '0;
    taps.lane1_search_q      = '0;
    taps.lane1_track_i       = '0;
    taps.lane1_track_q       = '0;
  end

  // Symbols
  always_comb begin
    symbols.valid             = symbol_valid;
    symbols.symbol.channel    = symbol_channel;
    symbols.symbol.epoch      = symbol_epoch;
    symbols.symbol.soft_value = symbol_soft;
    symbols.symbol.frame      = symbol_frame;
    symbols.symbol.stamp      = symbol_stamp;
    symbols.symbol.loop_word  = symbol_loop_word;
    symbols.symbol.esn0       = symbol_esn0;
    symbols.symbol.locked     = symbol_locked;
    symbols.symbol.b_share    = symbol_b_share;
  end

  // Jobs and soft buffer
  always_comb begin
    jobs.job_ready       = job_ready;
    jobs.rd_en           = rd_en;
    jobs.rd_channel      = rd_channel;
    jobs.rd_word         = rd_word;
    jobs.release_valid   = release_valid;
    jobs.release_channel = release_channel;
  end

  assign job_valid     = jobs.job_valid;
  assign job_channel   = jobs.job.channel;
  assign job_epoch     = jobs.job.epoch;
  assign job_is_frame  = jobs.job.is_frame;
  assign job_steps     = jobs.job.steps;
  assign job_frame     = jobs.job.frame;
  assign rd_valid      = jobs.rd_valid;
  assign rd_data       = jobs.rd_data;

  // Events
  assign events.ready  = event_ready;
  assign event_valid   = events.valid;
  assign event_code    = events.event_word.code;
  assign event_channel = events.event_word.channel;
  assign event_epoch   = events.event_word.epoch;
  assign event_frame   = events.event_word.frame;
  assign event_data    = events.event_word.data;
  assign event_aux     = events.event_word.aux;

  assign chain_delay   = chain_delay_ns(tap_rate);

  // Tap and symbol fields that no unit of this testbench reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_lane = ^{
    taps.token, taps.stamp, taps.gain, taps.search_valid, taps.search_i, taps.search_q,
    taps.track_valid, taps.track_i, taps.track_q, taps.lane1_valid, taps.lane1_gain,
    taps.lane1_search_i, taps.lane1_search_q, taps.lane1_track_i, taps.lane1_track_q,
    symbols.symbol.locked
  };

  wr_fsync u_fsync (
      .clk    (clk),
      .rst_n  (rst_n),
      .taps   (taps),
      .symbols(symbols),
      .jobs   (jobs),
      .events (events)
  );

endmodule

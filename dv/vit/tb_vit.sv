// Testbench top of wr_vit

module tb_vit
  import wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tap tokens
    input logic                 tap_valid,
    input logic [CHANNEL_W-1:0] tap_channel,
    input logic [  EPOCH_W-1:0] tap_epoch,

    // Jobs
    input  logic                 job_valid,
    output logic                 job_ready,
    input  logic [CHANNEL_W-1:0] job_channel,
    input  logic [  EPOCH_W-1:0] job_epoch,
    input  logic                 job_is_frame,
    input  logic [   STEP_W-1:0] job_steps,
    input  logic [  FRAME_W-1:0] job_frame,

    // Soft buffer reads and release
    output logic                 rd_en,
    output logic [CHANNEL_W-1:0] rd_channel,
    output logic [          8:0] rd_word,
    input  logic                 rd_valid,
    input  logic [         31:0] rd_data,
    output logic                 release_valid,
    output logic [CHANNEL_W-1:0] release_channel,

    // Payload buffers
    input  logic [PAYLOAD_BUFFERS-1:0] free,
    output logic                       claim_valid,
    output logic [       BUF_ID_W-1:0] claim_buffer,
    output logic                       beat_valid,
    input  logic                       beat_ready,
    output logic [       BUF_ID_W-1:0] beat_buffer,
    output logic [     AXI_DATA_W-1:0] beat_data,
    output logic                       beat_last,

    // Events
    output logic                 event_valid,
    input  logic                 event_ready,
    output logic [          3:0] event_code,
    output logic [CHANNEL_W-1:0] event_channel,
    output logic [  EPOCH_W-1:0] event_epoch,
    output logic [  FRAME_W-1:0] event_frame,
    output logic [         63:0] event_data,
    output logic [         31:0] event_aux,

    // Engine clock enable
    output logic gate_enable
);

  wr_tap_if taps ();
  wr_vitjob_if jobs ();
  wr_payload_if payload ();
  wr_event_if events ();

  // Tap bus: only the channel and epoch matter to the decoder
  always_comb begin
    taps.valid          = tap_valid;
    taps.token          = '0;
    taps.token.channel  = tap_channel;
    taps.token.epoch    = tap_epoch;
    taps.stamp          = '0;
    taps.gain           = GAIN_RESET;
    taps.search_valid   = 1'b0;
    taps.search_i       = '0;
    taps.search_q       = '0;
    taps.track_valid    = 1'b0;
    taps.track_i        = '0;
    taps.track_q        = '0;
    taps.lane1_valid    = 1'b0;
    taps.lane1_gain     = '0;
    taps.lane1_search_i = '0;
    taps.lane1_search_q = '0;
    taps.lane1_track_i  = '0;
    taps.lane1_track_q  = '0;
  end

  // Jobs and soft buffer
  always_comb begin
    jobs.job_valid    = job_valid;
    jobs.job.channel  = job_channel;
    jobs.job.epoch    = job_epoch;
    jobs.job.is_frame = job_is_frame;
    jobs.job.steps    = job_steps;
    jobs.job.frame    = job_frame;
    jobs.rd_valid     = rd_valid;
    jobs.rd_data      = rd_data;
  end

  assign job_ready          = jobs.job_ready;
  assign rd_en              = jobs.rd_en;
  assign rd_channel         = jobs.rd_channel;
  assign rd_word            = jobs.rd_word;
  assign release_valid      = jobs.release_valid;
  assign release_channel    = jobs.release_channel;

  // Payload buffers
  assign payload.free       = free;
  assign payload.beat_ready = beat_ready;
  assign claim_valid        = payload.claim_valid;
  assign claim_buffer       = payload.claim_buffer;
  assign beat_valid         = payload.beat_valid;
  assign beat_buffer        = payload.beat_buffer;
  assign beat_data          = payload.beat_data;
  assign beat_last          = payload.beat_last;

  // Events
  assign events.ready       = event_ready;
  assign event_valid        = events.valid;
  assign event_code         = events.event_word.code;
  assign event_channel      = events.event_word.channel;
  assign event_epoch        = events.event_word.epoch;
  assign event_frame        = events.event_word.frame;
  assign event_data         = events.event_word.data;
  assign event_aux          = events.event_word.aux;

  assign gate_enable        = u_vit.gate_enable;

  // Tap fields that no unit of this testbench reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_taps;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_taps = ^{
    taps.token, taps.stamp, taps.gain, taps.search_valid, taps.search_i, taps.search_q,
    taps.track_valid, taps.track_i, taps.track_q, taps.lane1_valid, taps.lane1_gain,
    taps.lane1_search_i, taps.lane1_search_q, taps.lane1_track_i, taps.lane1_track_q
  };

  wr_vit u_vit (
      .clk    (clk),
      .rst_n  (rst_n),
      .taps   (taps),
      .jobs   (jobs),
      .payload(payload),
      .events (events)
  );

endmodule

// Testbench top of wr_ctx

module tb_ctx
  import wr_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    // Channelizer frames
    input logic               frame_done,
    input logic               frame_bank,
    input logic [FRAME_W-1:0] frame_number,

    // Tokens
    output logic                      token_valid,
    input  logic                      token_ready,
    output logic [$bits(token_t)-1:0] token,

    // Detections and events: vit, fsync, trk, tsrch
    input  logic                          detection_valid,
    output logic                          detection_ready,
    input  logic [$bits(detection_t)-1:0] detection,
    input  logic [                   3:0] event_valid,
    output logic [                   3:0] event_ready,
    input  logic [    $bits(event_t)-1:0] vit_event,
    input  logic [    $bits(event_t)-1:0] fsync_event,
    input  logic [    $bits(event_t)-1:0] trk_event,
    input  logic [    $bits(event_t)-1:0] tsrch_event,

    // Records
    output logic                           record_valid,
    input  logic                           record_ready,
    output logic [$bits(record_req_t)-1:0] record,

    // Node memory updates
    output logic                            update_valid,
    input  logic                            update_ready,
    output logic [$bits(node_update_t)-1:0] update,

    // Commits and the shadow bank
    input  logic                         commit_valid,
    output logic                         commit_ready,
    input  logic [         CHANNELS-1:0] commit_mask,
    input  logic                         commit_abort,
    input  logic [          EPOCH_W-1:0] commit_epoch,
    input  logic                         shadow_write,
    input  logic [        CHANNEL_W-1:0] shadow_write_channel,
    input  logic [$bits(chan_cfg_t)-1:0] shadow_write_cfg,
    output logic [        CHANNEL_W-1:0] shadow_channel,
    output logic                         unlock_valid,
    output logic [        CHANNEL_W-1:0] unlock_channel,

    // Status
    input  logic                         status_req,
    input  logic [        CHANNEL_W-1:0] status_channel,
    output logic                         status_valid,
    output logic [                  2:0] status_state,
    output logic [          EPOCH_W-1:0] status_epoch,
    output logic                         status_pending,
    output logic [$bits(chan_cfg_t)-1:0] status_cfg,

    // Write-stage operation and late results, for the scoreboard's ordering
    output logic                 op_valid,
    output logic [          2:0] op_kind,
    output logic [CHANNEL_W-1:0] op_channel,
    output logic [  FRAME_W-1:0] op_frame,
    output logic                 op_late
);

  // Shadow bank at its reset values
  localparam chan_cfg_t SHADOW_RESET = '{
      enable: 1'b0,
      rate: 3'd5,
      timing_block: 2'd1,
      tolerance: 3'd2,
      length_limit: 8'd128,
      search_range: 10'h300,
      threshold: 16'h1800,
      sync_word: 32'h1ACFFC1D,
      loop_kp: 4'h5,
      loop_ki: 4'h9,
      timing_gain: 4'h4,
      lock_windows: 4'h4,
      antenna: 2'd0,
      combine_span: 3'd0,
      aid_enable: 1'b0,
      aid_range: 6'd16,
      aid_threshold: 16'h0E00,
      aid_frequency: '0
  };

  wr_frame_if frames ();
  wr_token_if tokens ();
  wr_detect_if detections ();
  wr_event_if tsrch_events ();
  wr_event_if trk_events ();
  wr_event_if fsync_events ();
  wr_event_if vit_events ();
  wr_record_if records ();
  wr_node_update_if updates ();
  wr_host_if #(.CHANNELS(CHANNELS)) host ();

  chan_cfg_t shadow[CHANNELS];

  // Frames
  assign frames.done = frame_done;
  assign frames.bank = frame_bank;
  assign frames.frame = frame_number;
  assign frames.stamp = '0;
  assign frames.gain = GAIN_RESET;
  assign frames.gain_b = GAIN_RESET;
  assign frames.b_present = 1'b0;
  assign frames.rd_i = '0;
  assign frames.rd_q = '0;
  assign frames.rd_i_b = '0;
  assign frames.rd_q_b = '0;
  assign frames.rd_en = 1'b0;
  assign frames.rd_bank = 1'b0;
  assign frames.rd_channel = '0;

  // Tokens
  assign token_valid = tokens.valid;
  assign tokens.ready = token_ready;
  assign token = tokens.token;

  // Inputs
  assign detections.valid = detection_valid;
  assign detections.result = detection_t'(detection);
  assign detection_ready = detections.ready;
  assign vit_events.valid = event_valid[0];
  assign fsync_events.valid = event_valid[1];
  assign trk_events.valid = event_valid[2];
  assign tsrch_events.valid = event_valid[3];
  assign vit_events.event_word = event_t'(vit_event);
  assign fsync_events.event_word = event_t'(fsync_event);
  assign trk_events.event_word = event_t'(trk_event);
  assign tsrch_events.event_word = event_t'(tsrch_event);
  assign event_ready = {tsrch_events.ready, trk_events.ready, fsync_events.ready, vit_events.ready};

  // Records
  assign record_valid = records.valid;
  assign records.ready = record_ready;
  assign record = records.record;

  // Host side
  assign commit_ready = host.commit_ready;
  assign host.commit_valid = commit_valid;
  assign host.commit_mask = commit_mask;
  assign host.commit_abort = commit_abort;
  assign host.commit_epoch = commit_epoch;
  assign shadow_channel = host.shadow_channel;
  assign host.shadow_cfg = ({1'b0, host.shadow_channel} < (CHANNEL_W + 1)'(CHANNELS)) ?
      shadow[host.shadow_channel[$clog2(
      CHANNELS
  )-1:0]] : SHADOW_RESET;
  assign unlock_valid = host.unlock_valid;
  assign unlock_channel = host.unlock_channel;
  assign host.status_req = status_req;
  assign host.status_channel = status_channel;
  assign status_valid = host.status_valid;
  assign status_state = host.status_state;
  assign status_epoch = host.status_epoch;
  assign status_pending = host.status_pending;
  assign status_cfg = host.status_cfg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        shadow[channel] <= SHADOW_RESET;
      end
    end else if (shadow_write) begin
      shadow[shadow_write_channel[$clog2(CHANNELS)-1:0]] <= chan_cfg_t'(shadow_write_cfg);
    end
  end

  logic late_result;

  wr_ctx #(
      .CHANNELS(CHANNELS)
  ) u_ctx (
      .clk         (clk),
      .rst_n       (rst_n),
      .frames      (frames),
      .tokens      (tokens),
      .detections  (detections),
      .tsrch_events(tsrch_events),
      .trk_events  (trk_events),
      .fsync_events(fsync_events),
      .vit_events  (vit_events),
      .records     (records),
      .updates     (updates),
      .host        (host),
      .late_result (late_result)
  );

  // Write-stage view for the scoreboard
  assign op_valid = u_ctx.s2_valid;
  assign op_kind = u_ctx.s2_kind;
  assign op_channel = u_ctx.s2_channel;
  assign op_frame = u_ctx.s2_frame;
  assign op_late = late_result;

  // Node memory updates, taken as the testbench decides
  assign update_valid = updates.valid;
  assign updates.ready = update_ready;
  assign update = updates.update;

  // Ports the unit does not drive or read
  logic unused_tb;
  assign unused_tb = ^{frames.rd_en, frames.rd_bank, frames.rd_channel, frames.rd_i, frames.rd_q,
      frames.gain, frames.gain_b, frames.b_present, frames.rd_i_b, frames.rd_q_b,
      shadow_write_channel};

endmodule

// wr_ctx with plain ports

module wr_ctx_ports
  import wr_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    // Frames
    input logic               frame_done,
    input logic               frame_bank,
    input logic [FRAME_W-1:0] frame_number,
    input logic [STAMP_W-1:0] frame_stamp,

    // Tokens
    output logic   token_valid,
    input  logic   token_ready,
    output token_t token,

    // Detections and events: vit, fsync, trk, tsrch
    input  logic             detection_valid,
    output logic             detection_ready,
    input  detection_t       detection,
    input  logic       [3:0] event_valid,
    output logic       [3:0] event_ready,
    input  event_t           vit_event,
    input  event_t           fsync_event,
    input  event_t           trk_event,
    input  event_t           tsrch_event,

    // Records
    output logic        record_valid,
    input  logic        record_ready,
    output record_req_t record,

    // Node memory updates
    output logic         update_valid,
    input  logic         update_ready,
    output node_update_t update,

    // Host
    input  logic                        commit_valid,
    input  logic        [ CHANNELS-1:0] commit_mask,
    input  logic                        commit_abort,
    input  logic        [  EPOCH_W-1:0] commit_epoch,
    output logic        [CHANNEL_W-1:0] shadow_channel,
    input  chan_cfg_t                   shadow_cfg,
    output logic                        unlock_valid,
    output logic        [CHANNEL_W-1:0] unlock_channel,
    input  logic                        status_req,
    input  logic        [CHANNEL_W-1:0] status_channel,
    output logic                        status_valid,
    output chan_state_e                 status_state,
    output logic        [  EPOCH_W-1:0] status_epoch,
    output logic                        status_pending,
    output chan_cfg_t                   status_cfg,

    output logic late_result
);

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

  assign frames.done  = frame_done;
  assign frames.bank  = frame_bank;
  assign frames.frame = frame_number;
  assign frames.stamp = frame_stamp;

  // Tie off the channelizer's side of the frame interface, which the scheduler does not use
  logic unused_frames;
  assign frames.rd_en = 1'b0;
  assign frames.rd_bank = 1'b0;
  assign frames.rd_channel = '0;
  assign frames.rd_i = '0;
  assign frames.rd_q = '0;
  assign unused_frames = ^{frames.rd_en, frames.rd_bank, frames.rd_channel, frames.rd_i, frames.rd_q};


  assign token_valid = tokens.valid;
  assign tokens.ready = token_ready;
  assign token = tokens.token;

  assign detections.valid = detection_valid;
  assign detections.result = detection;
  assign detection_ready = detections.ready;
  assign vit_events.valid = event_valid[0];
  assign fsync_events.valid = event_valid[1];
  assign trk_events.valid = event_valid[2];
  assign tsrch_events.valid = event_valid[3];
  assign vit_events.event_word = vit_event;
  assign fsync_events.event_word = fsync_event;
  assign trk_events.event_word = trk_event;
  assign tsrch_events.event_word = tsrch_event;
  assign event_ready = {tsrch_events.ready, trk_events.ready, fsync_events.ready, vit_events.ready};

  assign record_valid = records.valid;
  assign records.ready = record_ready;
  assign record = records.record;

  assign update_valid = updates.valid;
  assign updates.ready = update_ready;
  assign update = updates.update;

  assign host.commit_valid = commit_valid;
  assign host.commit_mask = commit_mask;
  assign host.commit_abort = commit_abort;
  assign host.commit_epoch = commit_epoch;
  assign shadow_channel = host.shadow_channel;
  assign host.shadow_cfg = shadow_cfg;
  assign unlock_valid = host.unlock_valid;
  assign unlock_channel = host.unlock_channel;
  assign host.status_req = status_req;
  assign host.status_channel = status_channel;
  assign status_valid = host.status_valid;
  assign status_state = host.status_state;
  assign status_epoch = host.status_epoch;
  assign status_pending = host.status_pending;
  assign status_cfg = host.status_cfg;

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

endmodule

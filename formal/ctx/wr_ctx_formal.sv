// Proof harness of wr_ctx at two channels

module wr_ctx_formal
  import wr_pkg::*;
#(
    parameter int unsigned CHANNELS = 2
) (
    input logic clk,
    input logic rst_n,

    // Every input is free
    input logic                            frame_done,
    input logic                            frame_bank,
    input logic        [      FRAME_W-1:0] frame_number,
    input logic        [      STAMP_W-1:0] frame_stamp,
    input logic                            token_ready,
    input logic                            detection_valid,
    input detection_t                      detection,
    input logic        [              3:0] event_valid,
    input event_t                          vit_event,
    input event_t                          fsync_event,
    input event_t                          trk_event,
    input event_t                          tsrch_event,
    input logic                            record_ready,
    input logic                            update_ready,
    input logic                            commit_valid,
    input logic        [     CHANNELS-1:0] commit_mask,
    input logic                            commit_abort,
    input logic        [      EPOCH_W-1:0] commit_epoch,
    input chan_cfg_t                       shadow_cfg,
    input logic                            status_req,
    input logic        [    CHANNEL_W-1:0] status_channel,
    input logic signed [CHAN_SAMPLE_W-1:0] frame_i,
    input logic signed [CHAN_SAMPLE_W-1:0] frame_q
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

  logic initial_cycle = 1'b1;

  // Start in reset
  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end
  end

  // Pulse a commit as the registers do, only after a cycle with commit_ready high and no pulse
  logic commit_allowed = 1'b0;

  always_ff @(posedge clk) begin
    commit_allowed <= host.commit_ready && !commit_valid;
  end

  always_comb begin
    if (commit_valid) begin
      assume (commit_allowed);
    end
  end

  assign frames.done = frame_done;
  assign frames.bank = frame_bank;
  assign frames.frame = frame_number;
  assign frames.stamp = frame_stamp;
  assign frames.rd_i = frame_i;
  assign frames.rd_q = frame_q;
  assign tokens.ready = token_ready;
  assign detections.valid = detection_valid;
  assign detections.result = detection;
  assign vit_events.valid = event_valid[0];
  assign fsync_events.valid = event_valid[1];
  assign trk_events.valid = event_valid[2];
  assign tsrch_events.valid = event_valid[3];
  assign vit_events.event_word = vit_event;
  assign fsync_events.event_word = fsync_event;
  assign trk_events.event_word = trk_event;
  assign tsrch_events.event_word = tsrch_event;
  assign records.ready = record_ready;
  assign updates.ready = update_ready;
  assign host.commit_valid = commit_valid;
  assign host.commit_mask = commit_mask;
  assign host.commit_abort = commit_abort;
  assign host.commit_epoch = commit_epoch;
  assign host.shadow_cfg = shadow_cfg;
  assign host.status_req = status_req;
  assign host.status_channel = status_channel;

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
      .host        (host)
  );

endmodule

// Channel control and scheduler

module wr_ctx
  import wr_pkg::*;
  import wr_ctx_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input  logic               clk,
    input  logic               rst_n,
           wr_frame_if.sched   frames,
           wr_token_if.source  tokens,
           wr_detect_if.sink   detections,
           wr_event_if.sink    tsrch_events,
           wr_event_if.sink    trk_events,
           wr_event_if.sink    fsync_events,
           wr_event_if.sink    vit_events,
           wr_record_if.source records,
           wr_node_update_if.source updates,
           wr_host_if.ctx      host,
    output logic               late_result
);

  localparam int unsigned TOKEN_DEPTH = 2;
  localparam int unsigned RECORD_DEPTH = 2;
  localparam int unsigned QUEUE_COUNT_W = 2;
  localparam int unsigned TOKEN_W = $bits(token_t);
  localparam int unsigned EVENT_SOURCES = 4;
  localparam int unsigned INDEX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;

  // Scheduler
  logic         [      FRAME_W-1:0] pass_frame;
  logic                             pass_bank;
  logic                             pass_active;
  logic         [      CHANNEL_W:0] scan_next;
  logic                             pass_overrun;
  logic         [     CHANNELS-1:0] scan_candidates;
  logic                             scan_found;
  logic         [    CHANNEL_W-1:0] scan_channel;

  // First stage: choose one operation
  logic         [     CHANNELS-1:0] walk_request;
  logic         [     CHANNELS-1:0] walk_candidates;
  logic                             walk_found;
  logic         [    CHANNEL_W-1:0] walk_channel;
  logic                             walk_previous;
  logic                             walk_yield;
  logic                             token_space;
  logic                             record_space;
  logic                             token_ok;
  event_t                           source_event    [EVENT_SOURCES];
  logic         [EVENT_SOURCES-1:0] source_valid;
  logic         [EVENT_SOURCES-1:0] source_ok;
  logic         [EVENT_SOURCES-1:0] source_grant;
  op_kind_e                         select_kind;
  logic         [    CHANNEL_W-1:0] select_channel;
  event_t                           select_event;
  logic                             select_record;
  logic                             detection_grant;

  // Write stage
  logic                             s2_valid;
  op_kind_e                         s2_kind;
  logic         [    CHANNEL_W-1:0] s2_channel;
  event_t                           s2_event;
  detection_t                       s2_detection;
  logic         [      FRAME_W-1:0] s2_frame;
  logic                             s2_bank;
  logic                             s2_record;

  // Control words
  logic         [     CHANNELS-1:0] channel_off;
  logic         [     CHANNELS-1:0] channel_framing;
  logic         [     CHANNELS-1:0] held_valid;
  logic                             held_set;
  logic         [    CHANNEL_W-1:0] held_channel;
  held_record_t                     held_record;
  logic                             token_push;
  token_t                           token_data;
  logic                             record_push;
  record_req_t                      record_data;

  // Queues
  logic         [QUEUE_COUNT_W-1:0] token_count;
  logic         [QUEUE_COUNT_W-1:0] record_count;
  logic                             token_ready;
  logic                             token_valid;
  logic         [      TOKEN_W-1:0] token_out;
  logic                             records_valid;
  logic                             records_ready;

  // Event sources in priority order
  assign source_event[0] = vit_events.event_word;
  assign source_event[1] = fsync_events.event_word;
  assign source_event[2] = trk_events.event_word;
  assign source_event[3] = tsrch_events.event_word;
  assign source_valid = {
    tsrch_events.valid, trk_events.valid, fsync_events.valid, vit_events.valid
  };

  // Track the frame pass
  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      scan_candidates[channel] = !channel_off[channel] && ((CHANNEL_W + 1)'(channel) >= scan_next);
    end
    scan_found   = |scan_candidates;
    scan_channel = '0;
    for (int channel = CHANNELS - 1; channel >= 0; channel--) begin
      if (scan_candidates[channel]) begin
        scan_channel = CHANNEL_W'(channel);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_frame <= '1;
      pass_bank <= 1'b0;
      pass_active <= 1'b0;
      scan_next <= '0;
      pass_overrun <= 1'b0;
    end else begin
      pass_overrun <= frames.done && pass_active;
      if (frames.done) begin
        pass_frame  <= frames.frame;
        pass_bank   <= frames.bank;
        pass_active <= 1'b1;
        scan_next   <= '0;
      end else if (select_kind == OP_TOKEN) begin
        scan_next <= {1'b0, scan_channel} + 1'b1;
      end else if (pass_active && !scan_found) begin
        pass_active <= 1'b0;
      end
    end
  end

  // Walk waiting commits and blocked aborts, lowest channel first
  always_comb begin
    walk_candidates = walk_request;
    if (s2_valid && ({1'b0, s2_channel} < (CHANNEL_W + 1)'(CHANNELS))) begin
      walk_candidates[s2_channel[INDEX_W-1:0]] = 1'b0;
    end
    walk_found   = |walk_candidates;
    walk_channel = '0;
    for (int channel = CHANNELS - 1; channel >= 0; channel--) begin
      if (walk_candidates[channel]) begin
        walk_channel = CHANNEL_W'(channel);
      end
    end
  end

  // Give another waiting operation every other cycle while a walk runs
  assign walk_yield = walk_previous && (token_ok || detections.valid || (|source_ok));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_previous <= 1'b0;
    end else begin
      walk_previous <= (select_kind == OP_COMMIT);
    end
  end

  // Keep one queue place for every token or record already in the pipeline
  assign token_space = (token_count + QUEUE_COUNT_W'(s2_valid && (s2_kind == OP_TOKEN)) +
      QUEUE_COUNT_W'(token_push)) < QUEUE_COUNT_W'(TOKEN_DEPTH);
  assign record_space = (record_count + QUEUE_COUNT_W'(s2_valid && s2_record) +
      QUEUE_COUNT_W'(record_push)) < QUEUE_COUNT_W'(RECORD_DEPTH);
  assign token_ok = pass_active && scan_found && token_space &&
      (record_space || !channel_framing[scan_channel[INDEX_W-1:0]]);

  // Hold an event of a channel whose aborted record is still waiting, so its records stay in order
  always_comb begin
    for (int source = 0; source < EVENT_SOURCES; source++) begin
      source_ok[source] = source_valid[source] &&
          (record_space || !ends_burst(source_event[source].code)) &&
          !(({1'b0, source_event[source].channel} < (CHANNEL_W + 1)'(CHANNELS)) &&
            held_valid[source_event[source].channel[INDEX_W-1:0]]);
    end
  end

  // Events that may write a record
  function automatic logic ends_burst(input event_code_e code);
    ends_burst = (code == EV_NO_TIMING) || (code == EV_NO_SYNC) || (code == EV_LOSS_OF_LOCK) ||
        (code == EV_BUSY) || (code == EV_DECODE_DONE);
  endfunction

  // Choose by fixed priority
  always_comb begin
    select_kind = OP_NONE;
    select_channel = '0;
    select_event = source_event[0];
    select_record = 1'b0;
    detection_grant = 1'b0;
    source_grant = '0;
    if (!rst_n) begin
      select_kind = OP_NONE;
    end else if (walk_found && !walk_yield) begin
      select_kind = OP_COMMIT;
      select_channel = walk_channel;
    end else if (token_ok) begin
      select_kind = OP_TOKEN;
      select_channel = scan_channel;
      select_record = channel_framing[scan_channel[INDEX_W-1:0]];
    end else if (detections.valid) begin
      select_kind = OP_DETECT;
      select_channel = detections.result.channel;
      detection_grant = 1'b1;
    end else begin
      for (int source = EVENT_SOURCES - 1; source >= 0; source--) begin
        if (source_ok[source]) begin
          source_grant = '0;
          source_grant[source] = 1'b1;
          select_event = source_event[source];
        end
      end
      if (|source_grant) begin
        select_kind = source_kind(source_grant);
        select_channel = select_event.channel;
        select_record = ends_burst(select_event.code);
      end
    end
  end

  // Operation kind of an event source
  function automatic op_kind_e source_kind(input logic [EVENT_SOURCES-1:0] grant);
    unique case (1'b1)
      grant[0]: source_kind = OP_VIT;
      grant[1]: source_kind = OP_FSYNC;
      grant[2]: source_kind = OP_TRK;
      grant[3]: source_kind = OP_TSRCH;
      default:  source_kind = OP_NONE;
    endcase
  endfunction

  assign detections.ready   = detection_grant;
  assign vit_events.ready   = source_grant[0];
  assign fsync_events.ready = source_grant[1];
  assign trk_events.ready   = source_grant[2];
  assign tsrch_events.ready = source_grant[3];

  // Register the operation for the write stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_kind <= OP_NONE;
      s2_channel <= '0;
      s2_record <= 1'b0;
    end else begin
      s2_valid <= (select_kind != OP_NONE);
      s2_kind <= select_kind;
      s2_channel <= select_channel;
      s2_record <= select_record;
    end
  end

  always_ff @(posedge clk) begin
    if (select_kind != OP_NONE) begin
      s2_event <= select_event;
      s2_detection <= detections.result;
      s2_frame <= pass_frame;
      s2_bank <= pass_bank;
    end
  end

  // Control words, write and result stages
  wr_ctx_core #(
      .CHANNELS(CHANNELS)
  ) u_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .s2_valid       (s2_valid),
      .s2_kind        (s2_kind),
      .s2_channel     (s2_channel),
      .s2_event       (s2_event),
      .s2_detection   (s2_detection),
      .s2_frame       (s2_frame),
      .s2_bank        (s2_bank),
      .pass_frame     (pass_frame),
      .pass_active    (pass_active),
      .scan_next      (scan_next),
      .commit_valid   (host.commit_valid),
      .commit_ready   (host.commit_ready),
      .commit_mask    (host.commit_mask[CHANNELS-1:0]),
      .commit_abort   (host.commit_abort),
      .commit_epoch   (host.commit_epoch),
      .shadow_channel (host.shadow_channel),
      .shadow_cfg     (host.shadow_cfg),
      .unlock_valid   (host.unlock_valid),
      .unlock_channel (host.unlock_channel),
      .status_req     (host.status_req),
      .status_channel (host.status_channel),
      .status_valid   (host.status_valid),
      .status_state   (host.status_state),
      .status_epoch   (host.status_epoch),
      .status_pending (host.status_pending),
      .status_cfg     (host.status_cfg),
      .held_valid     (held_valid),
      .held_set       (held_set),
      .held_channel   (held_channel),
      .held_record    (held_record),
      .token_push     (token_push),
      .token_data     (token_data),
      .record_push    (record_push),
      .record_data    (record_data),
      .channel_off    (channel_off),
      .channel_framing(channel_framing),
      .walk_request   (walk_request),
      .late_result    (late_result)
  );

  // Token queue
  wr_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(TOKEN_DEPTH)
  ) u_token_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (token_push),
      .in_ready (token_ready),
      .in_data  (token_data),
      .out_valid(token_valid),
      .out_ready(tokens.ready),
      .out_data (token_out),
      .count    (token_count)
  );

  assign tokens.valid = rst_n && token_valid;
  assign tokens.token = token_t'(token_out);

  // Records
  wr_ctx_record #(
      .CHANNELS   (CHANNELS),
      .QUEUE_DEPTH(RECORD_DEPTH)
  ) u_record (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (record_push),
      .push_data   (record_data),
      .queue_count (record_count),
      .held_set    (held_set),
      .held_channel(held_channel),
      .held_record (held_record),
      .held_valid  (held_valid),
      .out_valid   (records_valid),
      .out_ready   (records_ready),
      .out_record  (records.record)
  );

  // Node memory updates, which can hold a DECODED record at the port
  wr_ctx_update u_update (
      .clk         (clk),
      .rst_n       (rst_n),
      .record_valid(records_valid),
      .record_ready(records.ready),
      .record      (records.record),
      .port_valid  (records.valid),
      .port_ready  (records_ready),
      .updates     (updates)
  );

  // Signals that only the checker reads
  logic unused_ctx;
  assign unused_ctx = ^{token_ready, pass_overrun, frames.stamp};

endmodule

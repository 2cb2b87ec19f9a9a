// Write stage of the channel control

module wr_ctx_write
  import wr_pkg::*;
  import wr_ctx_pkg::*;
(
    // Operation in the write stage
    input logic                       channel_ok,
    input op_kind_e                   s2_kind,
    input logic       [CHANNEL_W-1:0] s2_channel,
    input event_t                     s2_event,
    input detection_t                 s2_detection,
    input logic       [  FRAME_W-1:0] s2_frame,

    // Scheduler position
    input logic [FRAME_W-1:0] pass_frame,
    input logic               pass_active,
    input logic [CHANNEL_W:0] scan_next,

    // Channel's control word, waiting commit and held record
    input ctx_word_t                word_old,
    input logic                     mailbox_valid,
    input logic                     mailbox_abort,
    input logic      [ EPOCH_W-1:0] mailbox_epoch,
    input logic                     held_valid,
    input logic                     shadow_enable,
    input logic      [  RATE_W-1:0] shadow_rate,
    input logic      [LENGTH_W-1:0] shadow_length_limit,
    input logic      [         1:0] shadow_antenna,
    input logic                     shadow_aid_enable,

    // Updated control word and the decisions behind it
    output ctx_word_t word,
    output logic      absorb,
    output logic      adopted,
    output logic      late,

    // Aborted record
    output logic         held_set,
    output held_record_t held_record,

    // Token and record
    output logic        token_make,
    output logic        token_aid_active,
    output logic        record_make,
    output record_req_t record_base,
    output logic        record_fill,
    output logic        record_loop,
    output logic        record_node,

    // Memory accesses
    output logic   burst_read,
    output logic   burst_write,
    output burst_t burst_wdata,
    output burst_t burst_wmask,
    output logic   cfg_read
);

  logic [FRAME_W-1:0] next_frame;
  logic               abort_first;
  logic               plain_adopt;
  logic               end_burst;
  logic               adopt_due;
  logic               event_current;
  logic [FRAME_W-1:0] due;
  logic [COUNT_W-1:0] hold_span;
  logic [FRAME_W-1:0] hold_elapsed;
  logic [FRAME_W-1:0] drain_left;
  logic               aid_running;
  logic [FRAME_W-1:0] hit_age;
  logic [COUNT_W-1:0] aid_span;

  // Frame of the channel's next token
  assign next_frame = (pass_active && ({1'b0, s2_channel} >= scan_next)) ? pass_frame :
      pass_frame + 1'b1;

  // Update the control word of the channel in the write stage
  always_comb begin
    word = word_old;
    absorb = 1'b0;
    abort_first = 1'b0;
    plain_adopt = 1'b0;
    end_burst = 1'b0;
    adopt_due = 1'b0;
    event_current = 1'b0;
    due = '0;
    hold_span = '0;
    hold_elapsed = '0;
    drain_left = '0;
    aid_running = 1'b0;
    hit_age = '0;
    aid_span = '0;
    token_make = 1'b0;
    token_aid_active = 1'b0;
    record_make = 1'b0;
    record_base = '0;
    record_fill = 1'b0;
    record_loop = 1'b0;
    record_node = 1'b0;
    burst_read = 1'b0;
    burst_write = 1'b0;
    burst_wdata = '0;
    burst_wmask = '0;
    cfg_read = 1'b0;
    held_set = 1'b0;
    held_record = '0;
    late = 1'b0;

    if (channel_ok) begin
      // Take a waiting commit, which is older than this operation
      if (mailbox_valid) begin
        absorb = 1'b1;
        word.pending_abort = (word.pending && word.pending_abort) || mailbox_abort;
        word.pending = 1'b1;
        word.pending_epoch = mailbox_epoch;
        if (!word.pending_abort && (word.state == ST_SEARCH) && !word.adopt_wait) begin
          word.adopt_wait = 1'b1;
          word.count = COUNT_W'(HIT_APPLY_FRAMES - 1);
        end
      end

      // Abort ahead of the operation, so that the operation sees the new epoch
      if (word.pending && word.pending_abort && !held_valid) begin
        abort_first = 1'b1;
        held_set = 1'b1;
        held_record.epoch = word.epoch;
        held_record.sequence_number = word.sequence_number;
        held_record.in_progress = word.burst_open;
        held_record.antenna = word.antenna;
        word.sequence_number = word.sequence_number + 1'b1;
        if ((word.state == ST_TIMING) || (word.state == ST_TRACK) || (word.state == ST_FRAME)) begin
          word.quiet = quiet_tokens(word.rate);
        end else if ((word.state == ST_DRAIN) && word.drain_hold) begin
          word.quiet = word.count;
        end
        word = adopt_word(word, shadow_enable, shadow_rate, shadow_length_limit, shadow_antenna,
                          shadow_aid_enable);
      end

      // Apply the operation
      unique case (s2_kind)
        OP_DETECT: begin
          if ((s2_detection.epoch == word.epoch) && s2_detection.hit &&
              (word.state == ST_SEARCH) && !word.hit_held) begin
            due = s2_detection.window_frame + FRAME_W'(HIT_APPLY_FRAMES);
            late = frame_reached(next_frame - 1'b1, due);
            word.hit_held = 1'b1;
            word.due_frame = due;
            burst_write = 1'b1;
            burst_wdata.coarse_word = s2_detection.nco_word;
            burst_wdata.peak = s2_detection.peak;
            burst_wdata.floor_level = s2_detection.floor_level;
            burst_wdata.exponent = s2_detection.exponent;
            burst_wdata.lane_weighted = s2_detection.lane_weighted;
            burst_wdata.lane_shift = s2_detection.lane_shift;
            burst_wdata.aided = s2_detection.aided;
            burst_wmask = '1;
          end
        end

        OP_VIT, OP_FSYNC, OP_TRK, OP_TSRCH: begin
          event_current = (s2_event.epoch == word.epoch);
          unique case (s2_event.code)
            EV_TIMING_DONE: begin
              if (event_current && (word.state == ST_TIMING)) begin
                word.state = ST_TRACK;
                burst_write = 1'b1;
                burst_wdata.timing_offset = s2_event.aux[3:0];
                burst_wmask.timing_offset = '1;
              end
            end

            EV_NO_TIMING, EV_NO_SYNC: begin
              if (event_current &&
                  (((s2_event.code == EV_NO_TIMING) && (word.state == ST_TIMING)) ||
                   ((s2_event.code == EV_NO_SYNC) && (word.state == ST_TRACK)))) begin
                end_burst = 1'b1;
                if (word.quiet == '0) begin
                  record_make = 1'b1;
                  record_fill = 1'b1;
                  record_base.header.status = (s2_event.code == EV_NO_TIMING) ? RS_NO_TIMING :
                      RS_NO_SYNC;
                  if (word.aid_enable) begin
                    word.aid_quiet = word.count;
                  end
                end
              end
            end

            EV_LOSS_OF_LOCK, EV_BUSY: begin
              if (event_current && ((word.state == ST_TRACK) || (word.state == ST_FRAME))) begin
                end_burst = 1'b1;
                record_make = 1'b1;
                record_fill = 1'b1;
                record_base.header.status = (s2_event.code == EV_BUSY) ? RS_BUSY : RS_LOST_LOCK;
                record_base.header.length = word.header_applied ? word.length : '0;
                record_node = word.header_applied;
                word.quiet = quiet_tokens(word.rate);
              end
            end

            EV_SYNC: begin
              if (event_current && (word.state == ST_TRACK)) begin
                word.state = ST_FRAME;
                burst_write = 1'b1;
                burst_wdata.sync_stamp = s2_event.data;
                burst_wdata.inverted = s2_event.aux[0];
                burst_wmask.sync_stamp = '1;
                burst_wmask.inverted = 1'b1;
              end
            end

            EV_FRAME_COMPLETE: begin
              if (event_current && (word.state == ST_FRAME)) begin
                word.state = ST_DRAIN;
                word.header_held = 1'b0;
                word.drain_hold = 1'b0;
                word.decoded = 1'b0;
                word.drain_late = 1'b0;
                drain_left = s2_event.frame + FRAME_W'(DRAIN_FRAMES) - next_frame;
                word.count = drain_left[FRAME_W-1] ? '0 : COUNT_W'(drain_left);
                burst_write = 1'b1;
                burst_wdata.loop_word = s2_event.data[NCO_W-1:0];
                burst_wdata.esn0 = s2_event.aux[ESN0_W-1:0];
                burst_wdata.b_share = s2_event.aux[ESN0_W+:SHARE_W];
                burst_wmask.loop_word = '1;
                burst_wmask.esn0 = '1;
                burst_wmask.b_share = '1;
              end
            end

            EV_HEADER: begin
              if (event_current && (word.state == ST_FRAME) && !word.header_held &&
                  !word.header_applied) begin
                due = s2_event.frame + FRAME_W'(HEADER_APPLY_FRAMES);
                late = frame_reached(next_frame - 1'b1, due);
                word.header_held = 1'b1;
                word.due_frame = due;
                word.length = s2_event.data[LENGTH_W-1:0];
                burst_write = 1'b1;
                burst_wdata.node = s2_event.data[LENGTH_W+:NODE_W];
                burst_wmask.node = '1;
              end
            end

            EV_DECODE_DONE: begin
              if (event_current && (word.state == ST_DRAIN) && !word.drain_hold && !word.decoded) begin
                word.decoded = 1'b1;
                record_make = 1'b1;
                record_fill = 1'b1;
                record_loop = 1'b1;
                record_base.header.status = s2_event.aux[0] ? RS_DECODED : RS_CRC_ERROR;
                record_base.header.node = s2_event.data[LENGTH_W+:NODE_W];
                record_base.header.length = s2_event.data[LENGTH_W-1:0];
                record_base.header.flags[FLAG_HAS_PAYLOAD] = s2_event.aux[1];
                record_base.has_payload = s2_event.aux[1];
                record_base.buffer = s2_event.aux[2];
              end else if (s2_event.aux[1]) begin
                // Free the payload buffer of a decode that no longer belongs to the channel
                record_make = 1'b1;
                record_base.discard = 1'b1;
                record_base.buffer = s2_event.aux[2];
                record_base.header.channel = s2_channel;
                record_base.header.epoch = s2_event.epoch;
              end
            end

            default: ;
          endcase
        end

        OP_TOKEN: begin
          if (word.state != ST_OFF) begin
            if (word.quiet != '0) begin
              word.quiet = word.quiet - 1'b1;
            end
            aid_running = (word.aid_quiet != '0);
            if (aid_running) begin
              word.aid_quiet = word.aid_quiet - 1'b1;
            end
            unique case (word.state)
              ST_SEARCH: begin
                if (word.hit_held && frame_reached(s2_frame, word.due_frame)) begin
                  word.state = ST_TIMING;
                  word.hit_held = 1'b0;
                  word.burst_open = 1'b1;
                  // Count the aided quiet time from the detection's window, in case the burst fails
                  hit_age = s2_frame - (word.due_frame - FRAME_W'(HIT_APPLY_FRAMES));
                  aid_span = aid_quiet_frames(word.rate, word.length_limit);
                  word.count = (aid_span > COUNT_W'(hit_age)) ?
                      aid_span - COUNT_W'(hit_age) - 1'b1 : '0;
                end else if (word.adopt_wait) begin
                  if (word.count == '0) begin
                    adopt_due = 1'b1;
                  end else begin
                    word.count = word.count - 1'b1;
                  end
                end
              end

              ST_TIMING, ST_TRACK: begin
                if (word.count != '0) begin
                  word.count = word.count - 1'b1;
                end
              end

              ST_FRAME: begin
                if (word.header_held && frame_reached(s2_frame, word.due_frame)) begin
                  word.header_held = 1'b0;
                  if (length_valid(word.length) && (word.length <= word.length_limit)) begin
                    word.header_applied = 1'b1;
                  end else begin
                    record_make = 1'b1;
                    record_fill = 1'b1;
                    record_node = 1'b1;
                    record_base.header.status = RS_HEADER;
                    record_base.header.length = word.length;
                    if (length_valid(word.length)) begin
                      // Sit out the rest of the burst, which ends (L x 16 - 20) symbols after the job
                      hold_span = COUNT_W'({word.length, 4'd0} - 12'd20) << symbol_shift(word.rate);
                      hold_elapsed = next_frame - (word.due_frame - FRAME_W'(HEADER_APPLY_FRAMES));
                      word.state = ST_DRAIN;
                      word.drain_hold = 1'b1;
                      word.count = (hold_span > COUNT_W'(hold_elapsed)) ?
                          hold_span - COUNT_W'(hold_elapsed) : '0;
                    end else begin
                      end_burst  = 1'b1;
                      word.quiet = quiet_tokens(word.rate);
                    end
                  end
                end
              end

              ST_DRAIN: begin
                if (word.count == '0) begin
                  if (word.drain_hold || word.decoded) begin
                    end_burst = 1'b1;
                  end else if (!word.drain_late) begin
                    late = 1'b1;
                    word.drain_late = 1'b1;
                  end
                end else begin
                  word.count = word.count - 1'b1;
                end
              end

              default: ;
            endcase
          end
        end

        default: ;
      endcase

      // Write the burst's record
      if (record_make && !record_base.discard) begin
        record_base.header.valid = 1'b1;
        record_base.header.channel = s2_channel;
        record_base.header.epoch = word.epoch;
        record_base.header.antenna = word.antenna;
        record_base.header.sequence_number = word.sequence_number;
        word.sequence_number = word.sequence_number + 1'b1;
        word.burst_open = 1'b0;
      end

      // End the burst
      if (end_burst) begin
        word.state = ST_SEARCH;
        word.hit_held = 1'b0;
        word.header_held = 1'b0;
        word.header_applied = 1'b0;
        word.drain_hold = 1'b0;
        word.decoded = 1'b0;
        word.drain_late = 1'b0;
        word.burst_open = 1'b0;
        word.count = '0;
        word.length = '0;
      end

      // Adopt at an idle point
      if (word.pending && !word.pending_abort &&
          ((word.state == ST_OFF) || end_burst || adopt_due)) begin
        plain_adopt = 1'b1;
        word = adopt_word(word, shadow_enable, shadow_rate, shadow_length_limit, shadow_antenna,
                          shadow_aid_enable);
      end

      // Mark a changed state or epoch for the next token
      if ((word.state != word_old.state) || (word.epoch != word_old.epoch) || abort_first ||
          plain_adopt) begin
        word.changed = 1'b1;
      end

      // Send the token
      if ((s2_kind == OP_TOKEN) && (word.state != ST_OFF)) begin
        token_make = 1'b1;
        token_aid_active = word.aid_enable && !(aid_running && !plain_adopt);
        word.changed = 1'b0;
      end

      burst_read = token_make || (record_make && record_fill);
      cfg_read   = token_make && !adopted;
    end
  end

  assign adopted = abort_first || plain_adopt;

  // Adopt the shadow settings
  function automatic ctx_word_t adopt_word(
      input ctx_word_t current, input logic enable, input logic [RATE_W-1:0] rate,
      input logic [LENGTH_W-1:0] length_limit, input logic [1:0] antenna, input logic aid_enable);
    adopt_word = current;
    adopt_word.epoch = current.pending_epoch;
    adopt_word.pending = 1'b0;
    adopt_word.pending_abort = 1'b0;
    adopt_word.adopt_wait = 1'b0;
    adopt_word.state = enable ? ST_SEARCH : ST_OFF;
    adopt_word.burst_open = 1'b0;
    adopt_word.hit_held = 1'b0;
    adopt_word.header_held = 1'b0;
    adopt_word.header_applied = 1'b0;
    adopt_word.drain_hold = 1'b0;
    adopt_word.decoded = 1'b0;
    adopt_word.drain_late = 1'b0;
    adopt_word.count = '0;
    adopt_word.length = '0;
    adopt_word.rate = rate;
    adopt_word.length_limit = length_limit;
    adopt_word.antenna = antenna;
    adopt_word.aid_enable = aid_enable;
    adopt_word.aid_quiet = '0;
    if (!enable) begin
      adopt_word.quiet = '0;
    end
  endfunction

  // Fields that only the checker reads
  logic unused_write;
  assign unused_write = ^{s2_detection.channel, s2_detection.window_stamp,
      s2_event.channel, s2_event.aux[31:24]};

endmodule

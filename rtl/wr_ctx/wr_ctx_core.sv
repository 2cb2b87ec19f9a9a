// Channel control words and their write stage

module wr_ctx_core
  import wr_pkg::*;
  import wr_ctx_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS,
    parameter int unsigned ADDR_W   = (CHANNELS > 1) ? $clog2(CHANNELS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Operation in the write stage
    input logic                       s2_valid,
    input op_kind_e                   s2_kind,
    input logic       [CHANNEL_W-1:0] s2_channel,
    input event_t                     s2_event,
    input detection_t                 s2_detection,
    input logic       [  FRAME_W-1:0] s2_frame,
    input logic                       s2_bank,

    // Scheduler position
    input logic [FRAME_W-1:0] pass_frame,
    input logic               pass_active,
    input logic [CHANNEL_W:0] scan_next,

    // Commit intake
    input logic                commit_valid,
    input logic [CHANNELS-1:0] commit_mask,
    input logic                commit_abort,
    input logic [ EPOCH_W-1:0] commit_epoch,

    // Shadow bank
    output logic      [CHANNEL_W-1:0] shadow_channel,
    input  chan_cfg_t                 shadow_cfg,
    output logic                      unlock_valid,
    output logic      [CHANNEL_W-1:0] unlock_channel,

    // Channel status
    input  logic                        status_req,
    input  logic        [CHANNEL_W-1:0] status_channel,
    output logic                        status_valid,
    output chan_state_e                 status_state,
    output logic        [  EPOCH_W-1:0] status_epoch,
    output logic                        status_pending,
    output chan_cfg_t                   status_cfg,

    // Aborted records waiting for the record port
    input  logic         [ CHANNELS-1:0] held_valid,
    output logic                         held_set,
    output logic         [CHANNEL_W-1:0] held_channel,
    output held_record_t                 held_record,

    // Results of the stage after the write
    output logic        token_push,
    output token_t      token_data,
    output logic        record_push,
    output record_req_t record_data,

    // Channel views for the first stage
    output logic [CHANNELS-1:0] channel_off,
    output logic [CHANNELS-1:0] channel_framing,
    output logic [CHANNELS-1:0] walk_request,

    // Late shared-engine results
    output logic late_result
);

  localparam int unsigned BURST_W = $bits(burst_t);
  localparam int unsigned CFG_W = $bits(chan_cfg_t);

  // Control words and commit intake
  // The control words are read and written every cycle with a bypass, so they stay in flops
  ctx_word_t   [ CHANNELS-1:0] words;
  logic        [ CHANNELS-1:0] mailbox_valid;
  logic        [ CHANNELS-1:0] mailbox_abort;
  logic        [  EPOCH_W-1:0] mailbox_epoch      [CHANNELS];
  logic        [ CHANNELS-1:0] cfg_valid;

  // Write stage
  logic                        channel_ok;
  logic        [   ADDR_W-1:0] address;
  logic        [  FRAME_W-1:0] next_frame;
  ctx_word_t                   word_old;
  ctx_word_t                   word;
  logic                        absorb;
  logic                        abort_first;
  logic                        plain_adopt;
  logic                        adopted;
  logic                        end_burst;
  logic                        adopt_due;
  logic                        event_current;
  logic        [  FRAME_W-1:0] due;
  logic        [  COUNT_W-1:0] hold_span;
  logic        [  FRAME_W-1:0] hold_elapsed;
  logic        [  FRAME_W-1:0] drain_left;
  logic                        token_make;
  logic                        record_make;
  record_req_t                 record_base;
  logic                        record_fill;
  logic                        record_loop;
  logic                        record_node;
  logic                        burst_read;
  logic                        burst_write;
  burst_t                      burst_wdata;
  burst_t                      burst_wmask;
  logic                        cfg_read;
  logic                        cfg_write;
  logic                        unlock;
  logic                        late;

  // Result stage
  logic                        s3_token_valid;
  token_t                      s3_token;
  logic                        s3_cfg_from_ram;
  logic                        s3_record_valid;
  record_req_t                 s3_record;
  logic                        s3_record_fill;
  logic                        s3_record_loop;
  logic                        s3_record_node;
  logic        [  BURST_W-1:0] burst_rdata;
  burst_t                      burst;
  logic        [    CFG_W-1:0] cfg_b_rdata;

  // Status port
  logic                        status_read;
  logic                        status_stage;
  logic        [CHANNEL_W-1:0] status_channel_q;
  logic                        status_forward;
  chan_cfg_t                   status_forward_cfg;
  logic                        status_a_en;
  logic        [    CFG_W-1:0] cfg_a_rdata;
  logic                        status_channel_ok;
  logic        [   ADDR_W-1:0] status_index;

  assign channel_ok = s2_valid && ({1'b0, s2_channel} < (CHANNEL_W + 1)'(CHANNELS));
  assign address = s2_channel[ADDR_W-1:0];

  // Frame of the channel's next token
  assign next_frame = (pass_active && ({1'b0, s2_channel} >= scan_next)) ? pass_frame :
      pass_frame + 1'b1;

  // Channel views
  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      channel_off[channel] = (words[channel].state == ST_OFF);
      channel_framing[channel] = (words[channel].state == ST_FRAME);
      walk_request[channel] = mailbox_valid[channel] ||
          (words[channel].pending && words[channel].pending_abort && !held_valid[channel]);
    end
  end

  // Update the control word of the channel in the write stage
  always_comb begin
    word_old = words[address];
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
    token_make = 1'b0;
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
      if (mailbox_valid[address]) begin
        absorb = 1'b1;
        word.pending_abort = (word.pending && word.pending_abort) || mailbox_abort[address];
        word.pending = 1'b1;
        word.pending_epoch = mailbox_epoch[address];
        if (!word.pending_abort && (word.state == ST_SEARCH) && !word.adopt_wait) begin
          word.adopt_wait = 1'b1;
          word.count = COUNT_W'(HIT_APPLY_FRAMES - 1);
        end
      end

      // Abort ahead of the operation, so that the operation sees the new epoch
      if (word.pending && word.pending_abort && !held_valid[address]) begin
        abort_first = 1'b1;
        held_set = 1'b1;
        held_record.epoch = word.epoch;
        held_record.sequence_number = word.sequence_number;
        held_record.in_progress = word.burst_open;
        word.sequence_number = word.sequence_number + 1'b1;
        if ((word.state == ST_TIMING) || (word.state == ST_TRACK) || (word.state == ST_FRAME)) begin
          word.quiet = quiet_tokens(word.rate);
        end else if ((word.state == ST_DRAIN) && word.drain_hold) begin
          word.quiet = word.count;
        end
        word = adopt_word(word, shadow_cfg.enable, shadow_cfg.rate, shadow_cfg.length_limit);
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
                burst_wmask.loop_word = '1;
                burst_wmask.esn0 = '1;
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
            unique case (word.state)
              ST_SEARCH: begin
                if (word.hit_held && frame_reached(s2_frame, word.due_frame)) begin
                  word.state = ST_TIMING;
                  word.hit_held = 1'b0;
                  word.burst_open = 1'b1;
                end else if (word.adopt_wait) begin
                  if (word.count == '0) begin
                    adopt_due = 1'b1;
                  end else begin
                    word.count = word.count - 1'b1;
                  end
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
        word = adopt_word(word, shadow_cfg.enable, shadow_cfg.rate, shadow_cfg.length_limit);
      end

      // Mark a changed state or epoch for the next token
      if ((word.state != word_old.state) || (word.epoch != word_old.epoch) || abort_first ||
          plain_adopt) begin
        word.changed = 1'b1;
      end

      // Send the token
      if ((s2_kind == OP_TOKEN) && (word.state != ST_OFF)) begin
        token_make   = 1'b1;
        word.changed = 1'b0;
      end

      burst_read = token_make || (record_make && record_fill);
      cfg_read   = token_make && !adopted;
    end
  end

  assign adopted = abort_first || plain_adopt;
  assign cfg_write = channel_ok && adopted;
  assign unlock = adopted && !(commit_valid && commit_mask[address]);
  assign held_channel = s2_channel;
  assign shadow_channel = s2_channel;
  assign late_result = late;

  // Adopt the shadow settings
  function automatic ctx_word_t adopt_word(input ctx_word_t current, input logic enable,
                                           input logic [RATE_W-1:0] rate,
                                           input logic [LENGTH_W-1:0] length_limit);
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
    if (!enable) begin
      adopt_word.quiet = '0;
    end
  endfunction

  // Store control words
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        words[channel] <= WORD_RESET;
      end
    end else if (channel_ok) begin
      words[address] <= word;
    end
  end

  // Hold commits until the pipeline takes them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mailbox_valid <= '0;
      mailbox_abort <= '0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        mailbox_epoch[channel] <= '0;
      end
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (commit_valid && commit_mask[channel]) begin
          mailbox_valid[channel] <= 1'b1;
          mailbox_epoch[channel] <= commit_epoch;
          mailbox_abort[channel] <= commit_abort ||
              (mailbox_abort[channel] && !(absorb && (address == ADDR_W'(channel))));
        end else if (absorb && (address == ADDR_W'(channel))) begin
          mailbox_valid[channel] <= 1'b0;
          mailbox_abort[channel] <= 1'b0;
        end
      end
    end
  end

  // Mark adopted settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_valid <= '0;
      unlock_valid <= 1'b0;
      unlock_channel <= '0;
    end else begin
      if (cfg_write) begin
        cfg_valid[address] <= 1'b1;
      end
      unlock_valid   <= channel_ok && unlock;
      unlock_channel <= s2_channel;
    end
  end

  // Burst information, one access per operation
  wr_ram_1p #(
      .WIDTH(BURST_W),
      .DEPTH(CHANNELS)
  ) u_burst_ram (
      .clk  (clk),
      .en   (burst_read || burst_write),
      .we   (burst_write),
      .addr (address),
      .wdata(burst_wdata),
      .wmask(burst_wmask),
      .rdata(burst_rdata)
  );

  // Active settings: port A for status reads, port B for the write stage
  wr_ram_2p #(
      .WIDTH(CFG_W),
      .DEPTH(CHANNELS)
  ) u_cfg_ram (
      .clk    (clk),
      .a_en   (status_a_en),
      .a_we   (1'b0),
      .a_addr (status_channel[ADDR_W-1:0]),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata(cfg_a_rdata),
      .b_en   (cfg_read || cfg_write),
      .b_we   (cfg_write),
      .b_addr (address),
      .b_wdata(shadow_cfg),
      .b_wmask('1),
      .b_rdata(cfg_b_rdata)
  );

  // Carry tokens and records to the result stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_token_valid  <= 1'b0;
      s3_record_valid <= 1'b0;
    end else begin
      s3_token_valid  <= token_make;
      s3_record_valid <= record_make;
    end
  end

  always_ff @(posedge clk) begin
    if (token_make) begin
      s3_token.channel <= s2_channel;
      s3_token.epoch <= word.epoch;
      s3_token.state <= word.state;
      s3_token.first <= word_old.changed || (word.state != word_old.state) ||
          (word.epoch != word_old.epoch) || adopted;
      s3_token.frame <= s2_frame;
      s3_token.bank <= s2_bank;
      s3_token.cfg <= shadow_cfg;
      s3_token.nco_word <= '0;
      s3_token.timing_offset <= '0;
      s3_token.coded_length <= (word.header_applied &&
          ((word.state == ST_FRAME) || (word.state == ST_DRAIN))) ? coded_length(
          word.length
      ) : '0;
      s3_cfg_from_ram <= !adopted;
    end
    if (record_make) begin
      s3_record <= record_base;
      s3_record_fill <= record_fill;
      s3_record_loop <= record_loop;
      s3_record_node <= record_node;
    end
  end

  // Fill tokens and records from the burst RAM
  assign burst = burst_t'(burst_rdata);

  always_comb begin
    token_push = s3_token_valid;
    token_data = s3_token;
    if (s3_cfg_from_ram) begin
      token_data.cfg = chan_cfg_t'(cfg_b_rdata);
    end
    if (s3_token.state != ST_SEARCH) begin
      token_data.nco_word = burst.coarse_word;
    end
    if ((s3_token.state == ST_TRACK) || (s3_token.state == ST_FRAME) ||
        (s3_token.state == ST_DRAIN)) begin
      token_data.timing_offset = burst.timing_offset;
    end

    record_push = s3_record_valid;
    record_data = s3_record;
    if (s3_record_fill) begin
      record_data.header.stamp = burst.sync_stamp;
      record_data.header.frequency = s3_record_loop ? burst.loop_word : burst.coarse_word;
      record_data.header.esn0 = s3_record_loop ? burst.esn0 : '0;
      record_data.header.flags[FLAG_INVERTED] = burst.inverted;
      record_data.header.exponent = burst.exponent;
      record_data.header.peak = burst.peak;
      record_data.header.floor_level = burst.floor_level;
      if (s3_record_node) begin
        record_data.header.node = burst.node;
      end
    end
  end

  // Answer a status read two cycles after the request
  assign status_read = rst_n && status_req && !status_stage && !status_valid;
  assign status_channel_ok = ({1'b0, status_channel_q} < (CHANNEL_W + 1)'(CHANNELS));
  assign status_a_en = status_read && !(channel_ok && adopted && (address == status_channel[ADDR_W-1:0]));
  assign status_index = status_channel_q[ADDR_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_stage <= 1'b0;
      status_valid <= 1'b0;
      status_channel_q <= '0;
      status_forward <= 1'b0;
    end else begin
      status_stage <= status_read;
      status_valid <= status_stage;
      if (status_read) begin
        status_channel_q <= status_channel;
        status_forward   <= !status_a_en;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (status_read) begin
      status_forward_cfg <= shadow_cfg;
    end
    if (status_stage) begin
      status_state <= status_channel_ok ? words[status_index].state : ST_OFF;
      status_epoch <= status_channel_ok ? words[status_index].epoch : '0;
      status_pending <= status_channel_ok &&
          (words[status_index].pending || mailbox_valid[status_index]);
      if (!status_channel_ok) begin
        status_cfg <= '0;
      end else if (!cfg_valid[status_index]) begin
        status_cfg <= ACTIVE_RESET;
      end else if (status_forward) begin
        status_cfg <= status_forward_cfg;
      end else begin
        status_cfg <= chan_cfg_t'(cfg_a_rdata);
      end
    end
  end

  // Fields that only the checker reads
  logic unused_core;
  assign unused_core = ^{s2_detection.channel, s2_detection.window_stamp,
      s2_event.channel, s2_event.aux[31:16]};

endmodule

// Commit atomicity properties for the proof

module wr_ctx_props
  import wr_pkg::*;
  import wr_ctx_pkg::*;
#(
    parameter int unsigned CHANNELS = 2,
    parameter int unsigned ADDR_W   = 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input ctx_word_t    [ CHANNELS-1:0] words,
    input logic         [ CHANNELS-1:0] mailbox_valid,
    input logic         [ CHANNELS-1:0] mailbox_abort,
    input logic         [  EPOCH_W-1:0] mailbox_epoch [CHANNELS],
    input logic                         channel_ok,
    input logic         [   ADDR_W-1:0] address,
    input ctx_word_t                    word_old,
    input logic                         absorb,
    input logic                         adopted,
    input logic                         commit_valid,
    input logic         [ CHANNELS-1:0] commit_mask,
    input logic                         record_make,
    input record_req_t                  record_base,
    input event_t                       s2_event,
    input logic                         held_set,
    input held_record_t                 held_record,
    input logic                         cfg_write,
    input logic                         burst_write,
    input chan_cfg_t                    shadow_cfg,
    input logic         [ CHANNELS-1:0] cfg_valid,
    input chan_cfg_t                    cfg_memory    [CHANNELS],
    input logic                         status_stage,
    input logic         [CHANNEL_W-1:0] status_channel,
    input logic                         status_valid,
    input chan_cfg_t                    status_cfg,
    input logic                         token_push,
    input token_t                       token_data
);

  // Values of the previous cycle
  logic                     checked = 1'b0;
  logic      [CHANNELS-1:0] served;
  logic      [CHANNELS-1:0] taken;
  logic      [CHANNELS-1:0] adopting;
  logic      [CHANNELS-1:0] committed;
  logic      [CHANNELS-1:0] pending_before;
  logic      [ EPOCH_W-1:0] pending_epoch  [CHANNELS];
  ctx_word_t                word_before    [CHANNELS];
  logic      [ EPOCH_W+1:0] waiting_before [CHANNELS];
  logic      [ EPOCH_W-1:0] burst_epoch    [CHANNELS];
  chan_cfg_t                active         [CHANNELS];
  chan_cfg_t                status_wanted;
  logic      [         3:0] mailbox_age    [CHANNELS];

  // Cycles since each channel's mailbox was filled
  always_ff @(posedge clk) begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (!rst_n) begin
        mailbox_age[channel] <= '0;
      end else if (commit_valid && commit_mask[channel]) begin
        mailbox_age[channel] <= 4'd1;
      end else if (mailbox_valid[channel] && (mailbox_age[channel] != '1)) begin
        mailbox_age[channel] <= mailbox_age[channel] + 1'b1;
      end
    end
  end

  // Settings each channel adopted last, every field taken in one step
  always_ff @(posedge clk) begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (!rst_n) begin
        active[channel] <= ACTIVE_RESET;
      end else if (cfg_write && (address == ADDR_W'(channel))) begin
        active[channel] <= shadow_cfg;
      end
    end
  end

  // The status answer shows the settings active in the cycle before it
  always_ff @(posedge clk) begin
    if (status_stage) begin
      status_wanted <= ({1'b0, status_channel} < (CHANNEL_W + 1)'(CHANNELS)) ?
          active[status_channel[ADDR_W-1:0]] : '0;
    end
  end

  always_ff @(posedge clk) begin
    checked <= rst_n;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      served[channel] <= channel_ok && (address == ADDR_W'(channel));
      taken[channel] <= absorb && (address == ADDR_W'(channel));
      adopting[channel] <= channel_ok && adopted && (address == ADDR_W'(channel));
      committed[channel] <= commit_valid && commit_mask[channel];
      pending_before[channel] <= mailbox_valid[channel] || words[channel].pending;
      pending_epoch[channel] <= mailbox_valid[channel] ? mailbox_epoch[channel] :
          words[channel].pending_epoch;
      word_before[channel] <= words[channel];
      waiting_before[channel] <= {
        mailbox_valid[channel], mailbox_abort[channel], mailbox_epoch[channel]
      };
      if (!words[channel].burst_open) begin
        burst_epoch[channel] <= words[channel].epoch;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (checked) begin
          // No context word changes except for the channel being served
          assert (served[channel] || (words[channel] == word_before[channel]));

          // A waiting commit changes only for a COMMIT naming the channel or its write stage
          assert (committed[channel] || taken[channel] ||
                  ({mailbox_valid[channel], mailbox_abort[channel], mailbox_epoch[channel]} ==
                   waiting_before[channel]));

          // A pending flag clears only by adopting the epoch it holds
          assert (!pending_before[channel] || mailbox_valid[channel] || words[channel].pending ||
                  (adopting[channel] && (words[channel].epoch == pending_epoch[channel])));

          // The epoch changes only by adoption
          assert (adopting[channel] || (words[channel].epoch == word_before[channel].epoch));

          // An open burst keeps the epoch it started under
          assert (!words[channel].burst_open || (words[channel].epoch == burst_epoch[channel]));
        end

        // A mailbox is taken within 2 + 2 k cycles of its pulse on channel k, and never waits
        // beside an abort of its channel
        assert (!mailbox_valid[channel] ||
                ((mailbox_age[channel] != '0) && (mailbox_age[channel] <= 4'(2 + 2 * channel))));
        assert (!(mailbox_valid[channel] && words[channel].pending && words[channel].pending_abort));
        for (int other = 0; other < CHANNELS; other++) begin
          assert (!(mailbox_valid[channel] && mailbox_valid[other]) ||
                  (mailbox_age[channel] == mailbox_age[other]));
        end

        // A burst is open in every state inside it
        assert (!((words[channel].state == ST_TIMING) || (words[channel].state == ST_TRACK) ||
                  (words[channel].state == ST_FRAME)) || words[channel].burst_open);
        assert (!((words[channel].state == ST_DRAIN) && !words[channel].drain_hold &&
                  !words[channel].decoded) || words[channel].burst_open);
        assert (!((words[channel].state == ST_OFF) || (words[channel].state == ST_SEARCH)) ||
                !words[channel].burst_open);
      end

      // No record mixes epochs: a burst's record carries the epoch the burst started under
      assert (!(channel_ok && record_make && !record_base.discard) ||
              (word_old.burst_open && (record_base.header.epoch == word_old.epoch) &&
               (record_base.header.epoch == burst_epoch[address])));

      // A payload is committed only for a decode of the channel's epoch
      assert (!(channel_ok && record_make && record_base.has_payload) ||
              (s2_event.epoch == record_base.header.epoch));

      // An aborted record carries the epoch it ended
      assert (!held_set || (held_record.epoch == word_old.epoch));

      // No commit is taken into a waiting abort
      assert (!(absorb && word_old.pending && word_old.pending_abort));

      // The active settings, ANTENNA and COMBINE_SPAN among them, are the adopted ones: the word's
      // copies, the settings memory, the status answer, every token and every record's ANTENNA
      for (int channel = 0; channel < CHANNELS; channel++) begin
        assert (words[channel].antenna == active[channel].antenna);
        assert (words[channel].rate == active[channel].rate);
        assert (words[channel].length_limit == active[channel].length_limit);
        assert (!cfg_valid[channel] || (cfg_memory[channel] == active[channel]));
        assert (cfg_valid[channel] || ((active[channel] == ACTIVE_RESET) &&
                                       (words[channel].state == ST_OFF)));
      end
      assert (!(channel_ok && record_make && !record_base.discard) ||
              (record_base.header.antenna == active[address].antenna));
      assert (!held_set || (held_record.antenna == active[address].antenna));
      assert (!status_valid || (status_cfg == status_wanted));
      assert (!token_push || (token_data.cfg == active[token_data.channel[ADDR_W-1:0]]));

      // The settings and burst memories are written only for the channel in the write stage
      assert (!cfg_write || (channel_ok && adopted));
      assert (!burst_write || channel_ok);

      // Reach a burst's record, an abort and an adoption that clears a pending flag
      cover (channel_ok && record_make && !record_base.discard);
      cover (held_set && word_old.burst_open);
      cover (checked && pending_before[0] && !mailbox_valid[0] && !words[0].pending);
      cover (cfg_write && (shadow_cfg.antenna == ANTENNA_COMBINED) && (shadow_cfg.combine_span != '0));
    end
  end

endmodule

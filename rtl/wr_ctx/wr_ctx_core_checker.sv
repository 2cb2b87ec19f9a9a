// Commit atomicity and epoch invariants of the control words

// The checker reads only some fields of the structures it watches
/* verilator lint_off UNUSEDSIGNAL */

module wr_ctx_core_checker
  import wr_pkg::*;
  import wr_ctx_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS,
    parameter int unsigned ADDR_W   = 5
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
    input logic                         commit_ready,
    input logic         [ CHANNELS-1:0] commit_mask,
    input logic                         record_make,
    input record_req_t                  record_base,
    input event_t                       s2_event,
    input logic                         held_set,
    input logic         [ CHANNELS-1:0] held_valid,
    input held_record_t                 held_record,
    input logic                         unlock_valid,
    input logic         [CHANNEL_W-1:0] unlock_channel,
    input logic                         late_result,
    input logic                         cfg_write,
    input logic                         burst_write,
    input logic                         cfg_read,
    input logic         [ CHANNELS-1:0] cfg_valid
);

  localparam int unsigned AGE_W = $clog2(2 * CHANNELS + 4) + 1;

  // Properties read registers only: every signal of a cycle is captured at its closing edge and
  // checked one cycle later, so that no simulator sees a combinational net after the edge.
  logic                     late_allowed;
  logic                     checked;
  logic      [CHANNELS-1:0] served;
  logic      [CHANNELS-1:0] taken;
  logic      [CHANNELS-1:0] adopting;
  logic      [CHANNELS-1:0] committed;
  logic      [CHANNELS-1:0] pending_before;
  logic      [ EPOCH_W-1:0] pending_epoch    [CHANNELS];
  logic      [ EPOCH_W-1:0] burst_epoch      [CHANNELS];
  ctx_word_t                word_before      [CHANNELS];
  logic      [ EPOCH_W+1:0] waiting_before   [CHANNELS];
  logic                     record_burst;
  logic                     record_open;
  logic                     record_epoch_ok;
  logic                     record_start_ok;
  logic                     payload_epoch_ok;
  logic                     held_epoch_ok;
  logic                     late_seen;
  logic                     writes_served;
  logic                     reads_written;
  logic                     adopt_seen;
  logic      [  ADDR_W-1:0] adopt_address;
  logic                     aid_quiet_started;
  logic                     aid_quiet_counted;
  logic                     aid_quiet_adopted;
  logic                     commit_allowed;
  logic                     commit_legal;
  logic                     commit_apart;
  logic                     commit_adopted;
  logic      [AGE_W-1:0]    commit_age       [CHANNELS];
  logic      [AGE_W-1:0]    commit_limit     [CHANNELS];
  logic      [CHANNELS-1:0] commit_in_time;
  logic      [AGE_W-1:0]    abort_age        [CHANNELS];
  logic      [CHANNELS-1:0] abort_in_time;

  // Allow late results only in the test that forces them
  initial late_allowed = $test$plusargs("ctx_late_ok");

  // Capture the cycle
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
    record_burst <= channel_ok && record_make && !record_base.discard;
    record_open <= word_old.burst_open;
    record_epoch_ok <= record_base.header.epoch == word_old.epoch;
    record_start_ok <= !word_old.burst_open || (record_base.header.epoch == burst_epoch[address]);
    payload_epoch_ok <= !(channel_ok && record_make && record_base.has_payload) ||
        (s2_event.epoch == record_base.header.epoch);
    held_epoch_ok <= !held_set || (held_record.epoch == word_old.epoch);
    late_seen <= late_result;
    writes_served <= (!cfg_write || (channel_ok && adopted)) && (!burst_write || channel_ok);
    reads_written <= !(channel_ok && cfg_read) || cfg_valid[address];
    adopt_seen <= rst_n && channel_ok && adopted;
    adopt_address <= address;
  end

  // Time each waiting commit from its pulse, and each waiting abort from the first cycle with its
  // slot free and no mailbox full, against one walk step every other cycle for every channel below
  always_ff @(posedge clk) begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (!rst_n) begin
        commit_age[channel]   <= '0;
        commit_limit[channel] <= '0;
      end else if (commit_valid && commit_mask[channel]) begin
        commit_age[channel]   <= AGE_W'(1);
        commit_limit[channel] <= AGE_W'(2) + (AGE_W'(channels_below(commit_mask, channel)) << 1);
      end else if (mailbox_valid[channel] && (commit_age[channel] != '1)) begin
        commit_age[channel] <= commit_age[channel] + 1'b1;
      end

      if (!rst_n || !words[channel].pending || !words[channel].pending_abort ||
          held_valid[channel] || (|mailbox_valid)) begin
        abort_age[channel] <= '0;
      end else if (abort_age[channel] != '1) begin
        abort_age[channel] <= abort_age[channel] + 1'b1;
      end
    end
  end

  // Capture the commit handshake and the taking of each commit
  always_ff @(posedge clk) begin
    commit_allowed <= commit_ready && !commit_valid;
    commit_legal <= !commit_valid || commit_allowed;
    commit_apart <= !(absorb && word_old.pending && word_old.pending_abort);
    commit_adopted <= !(absorb && (mailbox_abort[address] ? !held_valid[address] :
                                   (word_old.state == ST_OFF))) || adopted;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      commit_in_time[channel] <= !mailbox_valid[channel] ||
          (commit_age[channel] <= commit_limit[channel]);
      abort_in_time[channel] <= abort_age[channel] <= AGE_W'(2 + 2 * channel);
    end
  end

  // Channels of a mask below the one given
  function automatic int unsigned channels_below(input logic [CHANNELS-1:0] mask,
                                                 input int unsigned channel);
    channels_below = 0;
    for (int lower = 0; lower < CHANNELS; lower++) begin
      if ((lower < channel) && mask[lower]) begin
        channels_below++;
      end
    end
  endfunction

  // See the aided quiet time start and end, comparing each word with the cycle before
  always_ff @(posedge clk) begin
    aid_quiet_started <= 1'b0;
    aid_quiet_counted <= 1'b0;
    aid_quiet_adopted <= 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (rst_n && checked && served[channel]) begin
        if ((word_before[channel].aid_quiet == '0) && (words[channel].aid_quiet != '0)) begin
          aid_quiet_started <= 1'b1;
        end
        if ((word_before[channel].aid_quiet == COUNT_W'(1)) && (words[channel].aid_quiet == '0) &&
            !adopting[channel]) begin
          aid_quiet_counted <= 1'b1;
        end
        if ((word_before[channel].aid_quiet != '0) && adopting[channel]) begin
          aid_quiet_adopted <= 1'b1;
        end
      end
    end
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    // Change a control word only for the channel in the write stage
    a_word_served :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked && !served[channel] |-> words[channel] == word_before[channel])
    else $error("%m: control word of channel %0d changed while another was served", channel);

    // Change a waiting commit only for a COMMIT naming the channel or the write stage taking it
    a_mailbox_committed :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked && !committed[channel] && !taken[channel]
        |-> {mailbox_valid[channel], mailbox_abort[channel], mailbox_epoch[channel]} ==
            waiting_before[channel])
    else $error("%m: waiting commit of channel %0d changed", channel);

    // Clear a pending flag only by adopting the epoch it holds
    a_pending_adopted :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked && pending_before[channel] &&
        !(mailbox_valid[channel] || words[channel].pending)
        |-> adopting[channel] && (words[channel].epoch == pending_epoch[channel]))
    else $error("%m: pending flag of channel %0d cleared without adopting its epoch", channel);

    // Change the epoch only by adoption
    a_epoch_adopted :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked && !adopting[channel] |-> words[channel].epoch == word_before[channel].epoch)
    else $error("%m: epoch of channel %0d changed without adoption", channel);

    // Keep a burst open in every state inside it, and closed outside
    a_burst_open_inside :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked && ((words[channel].state == ST_TIMING) || (words[channel].state == ST_TRACK) ||
                    (words[channel].state == ST_FRAME) ||
                    ((words[channel].state == ST_DRAIN) && !words[channel].drain_hold &&
                     !words[channel].decoded))
        |-> words[channel].burst_open)
    else $error("%m: channel %0d inside a burst without an open burst", channel);

    a_burst_closed_outside :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked && ((words[channel].state == ST_OFF) || (words[channel].state == ST_SEARCH))
        |-> !words[channel].burst_open)
    else $error("%m: channel %0d has a burst open outside a burst", channel);

    // Leave OFF only with written settings, and keep the reset copies of the settings until then
    a_settings_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked && !cfg_valid[channel]
        |-> (words[channel].state == ST_OFF) && (words[channel].rate == ACTIVE_RESET.rate) &&
            (words[channel].length_limit == ACTIVE_RESET.length_limit) &&
            (words[channel].antenna == ACTIVE_RESET.antenna) &&
            (words[channel].aid_enable == ACTIVE_RESET.aid_enable))
    else $error("%m: channel %0d uses settings that were never adopted", channel);

    // Run the aided quiet time only with aiding on
    a_aid_quiet_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked && (words[channel].aid_quiet != '0) |-> words[channel].aid_enable)
    else $error("%m: aided quiet time of channel %0d runs with AID_ENABLE clear", channel);

    // Keep the epoch of an open burst
    a_burst_epoch :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked && words[channel].burst_open |-> words[channel].epoch == burst_epoch[channel])
    else $error("%m: channel %0d changed epoch inside a burst", channel);
  end

  // Write a burst's record inside the burst, with the epoch of the whole burst
  a_record_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && record_burst |-> record_open && record_epoch_ok && record_start_ok)
  else $error("%m: record epoch differs from the burst's epoch");

  // Write the settings and burst memories only for the channel in the write stage
  a_memory_writes :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> writes_served)
  else $error("%m: memory written outside the write stage's channel");

  // Read the settings memory only for a channel whose settings were written
  a_settings_read :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> reads_written)
  else $error("%m: settings memory read before the channel's first adoption");

  // Commit a payload only for a decode of the channel's epoch
  a_payload_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> payload_epoch_ok)
  else $error("%m: payload committed for another epoch");

  // Write an aborted record with the epoch it ended
  a_held_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> held_epoch_ok)
  else $error("%m: aborted record carries the wrong epoch");

  // Pulse a commit only after a cycle with commit_ready high and no pulse
  a_commit_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> commit_legal)
  else $error("%m: commit pulsed without commit_ready");

  // Never take a commit into a channel whose abort waits for its slot
  a_commit_apart :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> commit_apart)
  else $error("%m: commit merged into a waiting abort");

  // Adopt at once an abort with its slot free, or any commit to an OFF channel, when taken
  a_commit_adopted :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> commit_adopted)
  else $error("%m: abort or commit to an OFF channel taken without adoption");

  // Take a commit within 2 + 2 r cycles of its pulse, r being the channels of its mask below, and
  // apply a waiting abort of channel k within 2 + 2 k cycles once its slot is free and the
  // mailboxes are empty
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_commit
    a_commit_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) checked |-> commit_in_time[channel])
    else $error("%m: commit of channel %0d waited past its bound", channel);

    a_abort_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) checked |-> abort_in_time[channel])
    else $error("%m: waiting abort of channel %0d applied past its bound", channel);
  end

  // Unlock a shadow only once nothing is pending
  a_unlock_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      unlock_valid |-> !(mailbox_valid[unlock_channel[ADDR_W-1:0]] ||
                         words[unlock_channel[ADDR_W-1:0]].pending))
  else $error("%m: shadow of channel %0d unlocked while pending", unlock_channel);

  // Flag a shared-engine result that came after its application frame
  a_no_late_result :
  assert property (@(posedge clk) disable iff (!rst_n) checked && late_seen |-> late_allowed)
  else $error("%m: shared-engine result arrived after its application frame");

  // Cover an adoption of each ANTENNA code
  for (genvar code = 0; code < 4; code++) begin : g_antenna
    c_antenna_adopted :
    cover property (@(posedge clk) disable iff (!rst_n)
        adopt_seen && (words[adopt_address].antenna == 2'(code)));
  end

  // Cover the aided quiet time starting, ending by count and ending by adoption
  c_aid_quiet_start :
  cover property (@(posedge clk) disable iff (!rst_n) aid_quiet_started);

  c_aid_quiet_counted :
  cover property (@(posedge clk) disable iff (!rst_n) aid_quiet_counted);

  c_aid_quiet_adopted :
  cover property (@(posedge clk) disable iff (!rst_n) aid_quiet_adopted);

endmodule

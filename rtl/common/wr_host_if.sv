// Shadow bank, commit and channel status between wr_regs and wr_ctx

interface wr_host_if #(
    parameter int unsigned CHANNELS = wr_pkg::NUM_CHANNELS
);
  import wr_pkg::*;

  // Commit, one pulse per COMMIT write
  // A COMMIT write completes only in a cycle with commit_ready high and commit_valid low, and raises
  // commit_valid in the next cycle, so wr_ctx never has to refuse a commit.
  logic                    commit_valid;
  logic                    commit_ready;
  logic [CHANNELS-1:0]     commit_mask;
  logic                    commit_abort;
  logic [EPOCH_W-1:0]      commit_epoch;

  // Shadow read, combinational
  logic [CHANNEL_W-1:0] shadow_channel;
  chan_cfg_t            shadow_cfg;

  // Shadow unlock
  logic                 unlock_valid;
  logic [CHANNEL_W-1:0] unlock_channel;

  // Channel status read, answer some cycles later
  logic                 status_req;
  logic [CHANNEL_W-1:0] status_channel;
  logic                 status_valid;
  chan_state_e          status_state;
  logic [EPOCH_W-1:0]   status_epoch;
  logic                 status_pending;
  chan_cfg_t            status_cfg;

  modport regs(output commit_valid, input commit_ready, output commit_mask, output commit_abort,
               output commit_epoch,
               input shadow_channel, output shadow_cfg, input unlock_valid, input unlock_channel,
               output status_req, output status_channel, input status_valid, input status_state,
               input status_epoch, input status_pending, input status_cfg);
  modport ctx(input commit_valid, output commit_ready, input commit_mask, input commit_abort,
              input commit_epoch,
              output shadow_channel, input shadow_cfg, output unlock_valid, output unlock_channel,
              input status_req, input status_channel, output status_valid, output status_state,
              output status_epoch, output status_pending, output status_cfg);
endinterface

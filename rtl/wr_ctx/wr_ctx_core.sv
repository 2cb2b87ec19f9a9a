// Channel control words and memories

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
    input  logic                commit_valid,
    output logic                commit_ready,
    input  logic [CHANNELS-1:0] commit_mask,
    input  logic                commit_abort,
    input  logic [ EPOCH_W-1:0] commit_epoch,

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
  ctx_word_t   [CHANNELS-1:0]              words;
  logic        [CHANNELS-1:0]              mailbox_valid;
  logic        [CHANNELS-1:0]              mailbox_abort;
  logic        [ EPOCH_W-1:0]              mailbox_epoch [CHANNELS];
  logic        [CHANNELS-1:0]              cfg_valid;
  logic        [CHANNELS-1:0]              abort_waiting;

  // Write stage
  logic                                    channel_ok;
  logic        [  ADDR_W-1:0]              address;
  ctx_word_t                               word_old;
  ctx_word_t                               word;
  logic                                    absorb;
  logic                                    adopted;
  logic                                    token_make;
  logic                                    token_aid_active;
  logic                                    token_first;
  logic                                    token_framed;
  logic                                    record_make;
  record_req_t                             record_base;
  logic                                    record_fill;
  logic                                    record_loop;
  logic                                    record_node;
  logic                                    burst_read;
  logic                                    burst_write;
  burst_t                                  burst_wdata;
  burst_t                                  burst_wmask;
  logic                                    cfg_read;
  logic                                    cfg_write;
  logic                                    unlock;
  logic                                    late;

  // Memories and status port
  logic        [ BURST_W-1:0]              burst_rdata;
  logic        [   CFG_W-1:0]              cfg_b_rdata;
  logic                                    status_a_en;
  logic        [   CFG_W-1:0]              cfg_a_rdata;
  chan_state_e [CHANNELS-1:0]              states;
  logic        [CHANNELS-1:0][EPOCH_W-1:0] epochs;
  logic        [CHANNELS-1:0]              pending;

  assign channel_ok = s2_valid && ({1'b0, s2_channel} < (CHANNEL_W + 1)'(CHANNELS));
  assign address = s2_channel[ADDR_W-1:0];
  assign word_old = words[address];

  // Channel views
  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      channel_off[channel] = (words[channel].state == ST_OFF);
      channel_framing[channel] = (words[channel].state == ST_FRAME);
      abort_waiting[channel] = words[channel].pending && words[channel].pending_abort;
    end

    // Walk the mailboxes before any abort whose slot has freed, so that no channel's commit waits
    // for another channel's second walk step
    walk_request = (|mailbox_valid) ? mailbox_valid : (abort_waiting & ~held_valid);
  end

  // Update the control word of the channel in the write stage
  wr_ctx_write u_write (
      .channel_ok         (channel_ok),
      .s2_kind            (s2_kind),
      .s2_channel         (s2_channel),
      .s2_event           (s2_event),
      .s2_detection       (s2_detection),
      .s2_frame           (s2_frame),
      .pass_frame         (pass_frame),
      .pass_active        (pass_active),
      .scan_next          (scan_next),
      .word_old           (word_old),
      .mailbox_valid      (mailbox_valid[address]),
      .mailbox_abort      (mailbox_abort[address]),
      .mailbox_epoch      (mailbox_epoch[address]),
      .held_valid         (held_valid[address]),
      .shadow_enable      (shadow_cfg.enable),
      .shadow_rate        (shadow_cfg.rate),
      .shadow_length_limit(shadow_cfg.length_limit),
      .shadow_antenna     (shadow_cfg.antenna),
      .shadow_aid_enable  (shadow_cfg.aid_enable),
      .word               (word),
      .absorb             (absorb),
      .adopted            (adopted),
      .late               (late),
      .held_set           (held_set),
      .held_record        (held_record),
      .token_make         (token_make),
      .token_aid_active   (token_aid_active),
      .record_make        (record_make),
      .record_base        (record_base),
      .record_fill        (record_fill),
      .record_loop        (record_loop),
      .record_node        (record_node),
      .burst_read         (burst_read),
      .burst_write        (burst_write),
      .burst_wdata        (burst_wdata),
      .burst_wmask        (burst_wmask),
      .cfg_read           (cfg_read)
  );

  assign cfg_write = channel_ok && adopted;
  assign unlock = adopted && !(commit_valid && commit_mask[address]);
  assign held_channel = s2_channel;
  assign shadow_channel = s2_channel;
  assign late_result = late;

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

  // Hold a COMMIT off while a mailbox is full or an abort waits for its aborted-record slot, so
  // that no commit is ever merged into a mailbox or into a waiting abort
  assign commit_ready = !(|mailbox_valid) && !(|abort_waiting);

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
          mailbox_abort[channel] <= commit_abort;
          mailbox_epoch[channel] <= commit_epoch;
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

  // Tokens and records one cycle after the write stage
  assign token_first = word_old.changed || (word.state != word_old.state) ||
      (word.epoch != word_old.epoch) || adopted;
  assign token_framed = word.header_applied && ((word.state == ST_FRAME) || (word.state == ST_DRAIN));

  wr_ctx_result #(
      .BURST_W(BURST_W),
      .CFG_W  (CFG_W)
  ) u_result (
      .clk               (clk),
      .rst_n             (rst_n),
      .s2_channel        (s2_channel),
      .s2_frame          (s2_frame),
      .s2_bank           (s2_bank),
      .shadow_cfg        (shadow_cfg),
      .token_make        (token_make),
      .token_state       (word.state),
      .token_epoch       (word.epoch),
      .token_first       (token_first),
      .token_framed      (token_framed),
      .token_length      (word.length),
      .token_aid_active  (token_aid_active),
      .token_cfg_from_ram(!adopted),
      .record_make       (record_make),
      .record_base       (record_base),
      .record_fill       (record_fill),
      .record_loop       (record_loop),
      .record_node       (record_node),
      .burst_rdata       (burst_rdata),
      .cfg_rdata         (cfg_b_rdata),
      .token_push        (token_push),
      .token_data        (token_data),
      .record_push       (record_push),
      .record_data       (record_data)
  );

  // Status reads
  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      states[channel]  = words[channel].state;
      epochs[channel]  = words[channel].epoch;
      pending[channel] = words[channel].pending;
    end
  end

  wr_ctx_status #(
      .CHANNELS(CHANNELS),
      .ADDR_W  (ADDR_W),
      .CFG_W   (CFG_W)
  ) u_status (
      .clk           (clk),
      .rst_n         (rst_n),
      .status_req    (status_req),
      .status_channel(status_channel),
      .status_valid  (status_valid),
      .status_state  (status_state),
      .status_epoch  (status_epoch),
      .status_pending(status_pending),
      .status_cfg    (status_cfg),
      .states        (states),
      .epochs        (epochs),
      .pending       (pending),
      .mailbox_valid (mailbox_valid),
      .cfg_valid     (cfg_valid),
      .cfg_write     (cfg_write),
      .cfg_address   (address),
      .shadow_cfg    (shadow_cfg),
      .cfg_read      (status_a_en),
      .cfg_rdata     (cfg_a_rdata)
  );

endmodule

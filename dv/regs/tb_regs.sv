// Register block testbench wrapper

module tb_regs
  import wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    input  logic                  pps,

    // Commit and shadow
    input  logic                    commit_ready,
    output logic                    commit_valid,
    output logic [NUM_CHANNELS-1:0] commit_mask,
    output logic                    commit_abort,
    output logic [     EPOCH_W-1:0] commit_epoch,
    input  logic [   CHANNEL_W-1:0] shadow_channel,
    output logic [            31:0] shadow_cfg_word,
    output logic [            31:0] shadow_search_word,
    output logic [            31:0] shadow_sync_word,
    output logic [            31:0] shadow_loop_word,
    output logic [            31:0] shadow_aid_word,
    output logic [            31:0] shadow_aid_freq_word,
    input  logic                    unlock_valid,
    input  logic [   CHANNEL_W-1:0] unlock_channel,

    // Channel status
    output logic                   status_req,
    output logic [  CHANNEL_W-1:0] status_channel,
    input  logic                   status_valid,
    input  logic [            2:0] status_state,
    input  logic [    EPOCH_W-1:0] status_epoch,
    input  logic                   status_pending,
    input  logic [           31:0] status_sync_word,
    input  logic [            9:0] status_search_range,
    input  logic [           15:0] status_threshold,
    input  logic [            2:0] status_rate,
    input  logic [            1:0] status_antenna,
    input  logic [            2:0] status_combine_span,
    input  logic                   status_aid_enable,
    input  logic [AID_RANGE_W-1:0] status_aid_range,
    input  logic [           15:0] status_aid_threshold,
    input  logic [      NCO_W-1:0] status_aid_frequency,

    // Rings
    output logic [NUM_RINGS*64-1:0] ring_base,
    output logic [NUM_RINGS*5-1:0]  ring_size,
    output logic [NUM_RINGS*16-1:0] ring_consumer,
    output logic [NUM_RINGS*16-1:0] ring_coalesce_count,
    output logic [NUM_RINGS*32-1:0] ring_coalesce_timeout,
    output logic [NUM_RINGS-1:0]    ring_apply,
    output logic [NUM_RINGS-1:0]    ring_restart,
    input  logic [NUM_RINGS*16-1:0] ring_producer,
    input  logic [NUM_RINGS*32-1:0] ring_drops,
    input  logic [NUM_RINGS-1:0]    ring_halted,
    input  logic [NUM_RINGS-1:0]    ring_irq,
    input  logic [NUM_RINGS-1:0]    ring_applied,
    input  logic [NUM_RINGS-1:0]    ring_switched,

    // Global settings and status
    output logic [       15:0] gain_target,
    output logic               agc_freeze,
    output logic [        3:0] power_log2,
    output logic [        3:0] dc_shift,
    output logic [STAMP_W-1:0] timebase,
    input  logic               overflow_event,
    input  logic [       31:0] power_level,
    input  logic [       15:0] gain_level,
    input  logic               missed_window,
    input  logic               late_result,
    output logic               irq_records,
    output logic               irq_events,

    // Antenna B
    output logic        b_enable,
    output logic [ 7:0] b_loss_frames,
    input  logic        overflow_event_b,
    input  logic [31:0] power_level_b,
    input  logic [15:0] gain_level_b,
    input  logic        b_slip,
    input  logic        b_lost,
    input  logic        b_paired,
    input  logic        preset_counters,

    // Node memory settings
    output logic node_update_enable
);

  // Counter value that a preset loads, three counts below saturation
  localparam logic [31:0] COUNTER_PRESET = 32'hFFFF_FFFC;

  // Take the preset input only in runs that ask for it, because other harnesses leave it undriven
  logic preset_allowed;

  initial preset_allowed = $test$plusargs("counter_preset");

  wr_host_if host ();
  wr_ring_if rings ();
  wr_node_host_if node_host ();
  wr_node_update_if node_updates ();
  global_cfg_t global_cfg;

  // Flatten the interfaces
  assign host.commit_ready = commit_ready;
  assign commit_valid = host.commit_valid;
  assign commit_mask = host.commit_mask;
  assign commit_abort = host.commit_abort;
  assign commit_epoch = host.commit_epoch;
  assign host.shadow_channel = shadow_channel;
  logic [SETTINGS_WORDS-1:0][31:0] shadow_words;

  assign shadow_words = settings_words(host.shadow_cfg);
  assign shadow_cfg_word = shadow_words[0];
  assign shadow_search_word = shadow_words[1];
  assign shadow_sync_word = shadow_words[2];
  assign shadow_loop_word = shadow_words[3];
  assign shadow_aid_word = shadow_words[4];
  assign shadow_aid_freq_word = shadow_words[5];
  assign host.unlock_valid = unlock_valid;
  assign host.unlock_channel = unlock_channel;
  assign status_req = host.status_req;
  assign status_channel = host.status_channel;
  assign host.status_valid = status_valid;
  assign host.status_state = chan_state_e'(status_state);
  assign host.status_epoch = status_epoch;
  assign host.status_pending = status_pending;

  always_comb begin
    host.status_cfg = '0;
    host.status_cfg.sync_word = status_sync_word;
    host.status_cfg.search_range = status_search_range;
    host.status_cfg.threshold = status_threshold;
    host.status_cfg.rate = status_rate;
    host.status_cfg.antenna = status_antenna;
    host.status_cfg.combine_span = status_combine_span;
    host.status_cfg.aid_enable = status_aid_enable;
    host.status_cfg.aid_range = status_aid_range;
    host.status_cfg.aid_threshold = status_aid_threshold;
    host.status_cfg.aid_frequency = status_aid_frequency;
  end

  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      ring_base[ring*64+:64] = rings.cfg[ring].base;
      ring_size[ring*5+:5] = rings.cfg[ring].size_log2;
      ring_consumer[ring*16+:16] = rings.cfg[ring].consumer;
      ring_coalesce_count[ring*16+:16] = rings.cfg[ring].coalesce_count;
      ring_coalesce_timeout[ring*32+:32] = rings.cfg[ring].coalesce_timeout;
      rings.status[ring] = '0;
      rings.status[ring].producer = ring_producer[ring*16+:16];
      rings.status[ring].last_producer = ring_producer[ring*16+:16] ^ 16'h00FF;
      rings.status[ring].drops = ring_drops[ring*32+:32];
      rings.status[ring].halted = ring_halted[ring];
      rings.status[ring].error_response = {ring_halted[ring], 1'b0};
      rings.status[ring].error_address = {32'h0000_0001, 24'd0, 8'(ring)};
      rings.status[ring].irq_records = ring_irq[ring];
      rings.status[ring].applied = ring_applied[ring];
      rings.status[ring].switched = ring_switched[ring];
    end
  end

  assign ring_apply = rings.apply;
  assign ring_restart = rings.restart;
  assign gain_target = global_cfg.gain_target;
  assign agc_freeze = global_cfg.agc_freeze;
  assign power_log2 = global_cfg.power_log2;
  assign dc_shift = global_cfg.dc_shift;
  assign b_enable = global_cfg.b_enable;
  assign b_loss_frames = global_cfg.b_loss_frames;

  // Preload the saturating counters, which no test could fill by counting
  always @(posedge clk) begin
    if (preset_allowed && preset_counters) begin
      force u_regs.missed_count = COUNTER_PRESET;
      force u_regs.overflow_count = COUNTER_PRESET;
      force u_regs.late_count = COUNTER_PRESET;
      force u_regs.overflow_b_count = COUNTER_PRESET;
      force u_regs.slip_count = COUNTER_PRESET;
    end else begin
      release u_regs.missed_count;
      release u_regs.overflow_count;
      release u_regs.late_count;
      release u_regs.overflow_b_count;
      release u_regs.slip_count;
    end
  end

  wr_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (3'b000),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .pps             (pps),
      .host            (host),
      .rings           (rings),
      .node_memory     (node_host),
      .global_cfg      (global_cfg),
      .timebase        (timebase),
      .overflow_event  (overflow_event),
      .power_level     (power_level),
      .gain_level      (gain_level),
      .missed_window   (missed_window),
      .late_result     (late_result),
      .overflow_event_b(overflow_event_b),
      .power_level_b   (power_level_b),
      .gain_level_b    (gain_level_b),
      .b_slip          (b_slip),
      .b_lost          (b_lost),
      .b_paired        (b_paired),
      .irq_records     (irq_records),
      .irq_events      (irq_events)
  );

  assign node_update_enable  = node_host.update_enable;

  // Node memory with no block updates
  assign node_updates.valid  = 1'b0;
  assign node_updates.update = '0;

  wr_node u_node (
      .clk    (clk),
      .rst_n  (rst_n),
      .updates(node_updates),
      .host   (node_host)
  );

endmodule

// Host registers and timebase

module wr_regs
  import wr_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 psel,
    input  logic                                 penable,
    input  logic                                 pwrite,
    // Byte lane bits 1:0 of the address are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                [APB_ADDR_W-1:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                [APB_DATA_W-1:0] pwdata,
    input  logic                [           3:0] pstrb,
    // Protection attributes are accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                [           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                [APB_DATA_W-1:0] prdata,
    output logic                                 pready,
    output logic                                 pslverr,
    input  logic                                 pps,
           wr_host_if.regs                       host,
           wr_ring_if.regs                       rings,
           wr_node_host_if.regs                  node_memory,
    output global_cfg_t                          global_cfg,
    output logic                [   STAMP_W-1:0] timebase,
    input  logic                                 overflow_event,
    input  logic                [          31:0] power_level,
    input  logic                [          15:0] gain_level,
    input  logic                                 missed_window,
    input  logic                                 late_result,
    input  logic                                 overflow_event_b,
    input  logic                [          31:0] power_level_b,
    input  logic                [          15:0] gain_level_b,
    input  logic                                 b_slip,
    input  logic                                 b_lost,
    input  logic                                 b_paired,
    output logic                                 irq_records,
    output logic                                 irq_events
);

  localparam logic [31:0] ID_VALUE = 32'h5752_0001;
  localparam int unsigned IRQ_W = 18;
  localparam logic [IRQ_W-1:0] IRQ_RECORDS_MASK = 18'h0_000F;
  localparam logic [IRQ_W-1:0] IRQ_EVENTS_MASK = 18'h3_FFF0;
  localparam int unsigned IRQ_OVERFLOW = 12;
  localparam int unsigned IRQ_MISSED = 13;
  localparam int unsigned IRQ_PPS = 14;
  localparam int unsigned IRQ_LATE = 15;
  localparam int unsigned IRQ_B_LOST = 16;
  localparam int unsigned IRQ_B_OVERFLOW = 17;
  localparam logic [31:0] CTRL_RESET = 32'h0000_0AA0;
  localparam logic [31:0] CTRL_MASK = 32'h0000_1FF1;
  localparam int unsigned CTRL_B_ENABLE = 12;
  localparam logic [3:0] POWER_LOG2_MIN = 4'd10;
  localparam logic [7:0] B_LOSS_FRAMES_RESET = 8'h10;

  // Register offsets
  localparam logic [7:0] A_ID = 8'h00;
  localparam logic [7:0] A_CTRL = 8'h04;
  localparam logic [7:0] A_GAIN_TARGET = 8'h08;
  localparam logic [7:0] A_POWER = 8'h0C;
  localparam logic [7:0] A_GAIN = 8'h10;
  localparam logic [7:0] A_IRQ_STATUS = 8'h14;
  localparam logic [7:0] A_IRQ_ENABLE = 8'h18;
  localparam logic [7:0] A_COMMIT_MASK = 8'h20;
  localparam logic [7:0] A_COMMIT = 8'h24;
  localparam logic [7:0] A_EPOCH = 8'h28;
  localparam logic [7:0] A_MISSED = 8'h2C;
  localparam logic [7:0] A_OVERFLOWS = 8'h30;
  localparam logic [7:0] A_LATE = 8'h34;
  localparam logic [7:0] A_POWER_B = 8'h38;
  localparam logic [7:0] A_GAIN_B = 8'h3C;
  localparam logic [7:0] A_TB_STEP_NS = 8'h40;
  localparam logic [7:0] A_TB_STEP_FRAC = 8'h44;
  localparam logic [7:0] A_TB_NOW_LO = 8'h48;
  localparam logic [7:0] A_TB_NOW_HI = 8'h4C;
  localparam logic [7:0] A_TB_LOAD_LO = 8'h50;
  localparam logic [7:0] A_TB_LOAD_HI = 8'h54;
  localparam logic [7:0] A_TB_CTRL = 8'h58;
  localparam logic [7:0] A_PPS_LO = 8'h5C;
  localparam logic [7:0] A_PPS_HI = 8'h60;
  localparam logic [7:0] A_OVERFLOWS_B = 8'h64;
  localparam logic [7:0] A_B_SLIPS = 8'h68;
  localparam logic [7:0] A_B_LOSS_FRAMES = 8'h6C;
  localparam logic [7:0] A_B_STATUS = 8'h70;

  localparam logic [5:0] R_BASE_LO = 6'h00;
  localparam logic [5:0] R_BASE_HI = 6'h04;
  localparam logic [5:0] R_SIZE = 6'h08;
  localparam logic [5:0] R_APPLY = 6'h0C;
  localparam logic [5:0] R_PRODUCER = 6'h10;
  localparam logic [5:0] R_CONSUMER = 6'h14;
  localparam logic [5:0] R_STATUS = 6'h18;
  localparam logic [5:0] R_RESTART = 6'h1C;
  localparam logic [5:0] R_DROPS = 6'h20;
  localparam logic [5:0] R_ERROR_LO = 6'h24;
  localparam logic [5:0] R_ERROR_HI = 6'h28;
  localparam logic [5:0] R_COALESCE_COUNT = 6'h2C;
  localparam logic [5:0] R_COALESCE_TIMEOUT = 6'h30;
  localparam logic [5:0] R_LAST_PRODUCER = 6'h34;

  localparam logic [SETTINGS_WORDS-1:0][31:0] WORDS_RESET = settings_words(SETTINGS_RESET);
  localparam logic [31:0] CFG_RESET = WORDS_RESET[0];
  localparam logic [31:0] SEARCH_RESET = WORDS_RESET[1];
  localparam logic [31:0] SYNC_RESET = WORDS_RESET[2];
  localparam logic [31:0] LOOP_RESET = WORDS_RESET[3];
  localparam logic [31:0] AID_RESET = WORDS_RESET[4];
  localparam logic [31:0] AID_FREQ_RESET = WORDS_RESET[5];
  localparam logic [31:0] CFG_MASK = 32'h03FF_073F;
  localparam logic [31:0] SEARCH_MASK = 32'hFFFF_03FF;
  localparam logic [31:0] LOOP_MASK = 32'h0007_FFFF;
  localparam logic [31:0] AID_MASK = 32'hFFFF_3F01;
  localparam int unsigned AID_ENABLE_BIT = 0;
  localparam logic [2:0] STATUS_WORDS = 3'(SETTINGS_WORDS + 1);

  // Shadow bank
  logic [31:0] shadow_cfg_word[NUM_CHANNELS];
  logic [31:0] shadow_search_word[NUM_CHANNELS];
  logic [31:0] shadow_sync_word[NUM_CHANNELS];
  logic [31:0] shadow_loop_word[NUM_CHANNELS];
  logic [31:0] shadow_aid_word[NUM_CHANNELS];
  logic [31:0] shadow_aid_freq_word[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] locked;

  // Global registers
  logic [31:0] ctrl;
  logic [15:0] gain_target;
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  logic [NUM_CHANNELS-1:0] commit_mask;
  logic [EPOCH_W-1:0] epoch;
  logic [31:0] missed_count;
  logic [31:0] overflow_count;
  logic [31:0] late_count;

  // Antenna B
  logic [31:0] overflow_b_count;
  logic [31:0] slip_count;
  logic [7:0] b_loss_frames;
  logic b_lost_held;
  logic b_paired_previous;
  logic b_enable;

  // Timebase
  logic [7:0] step_ns;
  logic [STAMP_FRAC_W-1:0] step_frac;
  logic [STAMP_W-1:0] load_value;
  logic load_armed;
  logic [STAMP_W-1:0] pps_capture;
  logic [31:0] now_high_capture;
  logic pps_edge;

  // Rings
  logic [AXI_ADDR_W-1:0] ring_base[NUM_RINGS];
  logic [3:0] ring_size[NUM_RINGS];
  logic [RING_INDEX_W-1:0] ring_consumer[NUM_RINGS];
  logic [15:0] ring_coalesce_count[NUM_RINGS];
  logic [31:0] ring_coalesce_timeout[NUM_RINGS];
  logic [NUM_RINGS-1:0] ring_apply_pending;
  logic [NUM_RINGS-1:0] ring_halted_previous;
  logic [31:0] ring_drops_previous[NUM_RINGS];

  // Access decode
  logic access;
  logic write_access;
  logic read_access;
  logic strobe_error;
  logic [APB_ADDR_W-1:0] word_address;
  logic [3:0] region;
  logic [7:0] global_offset;
  logic [1:0] ring_index;
  logic [5:0] ring_offset;
  logic [CHANNEL_W-1:0] channel_index;
  logic [2:0] channel_word;
  logic is_global;
  logic is_ring;
  logic is_shadow;
  logic is_status;
  logic decode_hit;
  logic read_only_write;
  logic locked_write;
  logic status_wait;
  logic commit_wait;
  logic status_done;
  logic [31:0] status_data[SETTINGS_WORDS+1];
  logic node_hit;
  logic node_read_only;
  logic node_wait;
  logic load_locked;
  logic [31:0] node_read_data;
  logic load_write;
  logic [CHANNEL_W-1:0] load_channel;
  logic load_fresh;
  logic load_valid;
  logic [NCO_W-1:0] load_frequency;
  logic [31:0] read_data;
  logic accept;

  assign access = psel && penable && rst_n;

  // Decode from the word address, so the byte lane bits select nothing
  assign word_address = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign region = word_address[15:12];
  assign global_offset = word_address[7:0];
  assign ring_index = word_address[7:6];
  assign ring_offset = word_address[5:0];
  assign channel_index = word_address[9:5];
  assign channel_word = word_address[4:2];
  assign is_global = (region == 4'h0) && (word_address[11:8] == 4'h0);
  assign is_ring = (region == 4'h0) && (word_address[11:8] == 4'h1);
  assign is_shadow = (region == 4'h1) && (word_address[11:10] == 2'b00) &&
      (channel_word < 3'(SETTINGS_WORDS));
  assign is_status = (region == 4'h2) && (word_address[11:10] == 2'b00) &&
      (channel_word < STATUS_WORDS);

  // Decide which addresses exist
  always_comb begin
    decode_hit = 1'b0;
    read_only_write = 1'b0;
    if (is_global) begin
      unique case (global_offset)
        A_ID, A_POWER, A_GAIN, A_EPOCH, A_MISSED, A_OVERFLOWS, A_LATE, A_POWER_B, A_GAIN_B,
        A_TB_NOW_LO, A_TB_NOW_HI, A_PPS_LO, A_PPS_HI, A_OVERFLOWS_B, A_B_SLIPS, A_B_STATUS: begin
          decode_hit = 1'b1;
          read_only_write = 1'b1;
        end
        A_CTRL, A_GAIN_TARGET, A_IRQ_STATUS, A_IRQ_ENABLE, A_COMMIT_MASK, A_COMMIT, A_TB_STEP_NS,
        A_TB_STEP_FRAC, A_TB_LOAD_LO, A_TB_LOAD_HI, A_TB_CTRL, A_B_LOSS_FRAMES: begin
          decode_hit = 1'b1;
        end
        default: begin
          decode_hit = node_hit;
          read_only_write = node_read_only;
        end
      endcase
    end else if (is_ring) begin
      unique case (ring_offset)
        R_PRODUCER, R_STATUS, R_DROPS, R_ERROR_LO, R_ERROR_HI, R_LAST_PRODUCER: begin
          decode_hit = 1'b1;
          read_only_write = 1'b1;
        end
        R_BASE_LO, R_BASE_HI, R_SIZE, R_APPLY, R_CONSUMER, R_RESTART, R_COALESCE_COUNT,
        R_COALESCE_TIMEOUT: begin
          decode_hit = 1'b1;
        end
        default: decode_hit = 1'b0;
      endcase
    end else if (is_shadow) begin
      decode_hit = 1'b1;
    end else if (is_status) begin
      decode_hit = 1'b1;
      read_only_write = 1'b1;
    end
  end

  assign strobe_error = pwrite && (pstrb != 4'hF);
  assign locked_write = pwrite && is_shadow && locked[channel_index];
  assign status_wait = is_status && !pwrite && !status_done;
  // Hold a COMMIT write until the channel control can take it, unless it returns PSLVERR
  assign commit_wait = access && pwrite && is_global && (global_offset == A_COMMIT) &&
      !strobe_error && !(host.commit_ready && !host.commit_valid);
  assign accept = access && !status_wait && !node_wait && !commit_wait;
  assign write_access = accept && pwrite && decode_hit && !strobe_error && !locked_write &&
      !load_locked && !read_only_write;
  assign read_access = accept && !pwrite && decode_hit;

  // Respond
  assign pready = accept;
  assign pslverr = accept && (!decode_hit || strobe_error || locked_write || load_locked);
  assign prdata = (read_access) ? read_data : '0;

  // Fetch channel status from the control unit
  assign host.status_req = access && is_status && !pwrite && !status_done;
  assign host.status_channel = channel_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_done <= 1'b0;
    end else if (accept) begin
      status_done <= 1'b0;
    end else if (host.status_valid && host.status_req) begin
      status_done <= 1'b1;
    end
  end

  logic [SETTINGS_WORDS-1:0][31:0] status_words;

  assign status_words = settings_words(host.status_cfg);

  always_ff @(posedge clk) begin
    if (host.status_valid && host.status_req) begin
      status_data[0] <= {host.status_epoch, 12'd0, host.status_pending, host.status_state};
      for (int word = 0; word < SETTINGS_WORDS; word++) begin
        status_data[word+1] <= status_words[word];
      end
    end
  end

  // Unpack the shadow words for the control unit
  always_comb begin
    host.shadow_cfg.enable = shadow_cfg_word[host.shadow_channel][0];
    host.shadow_cfg.rate = shadow_cfg_word[host.shadow_channel][3:1];
    host.shadow_cfg.timing_block = shadow_cfg_word[host.shadow_channel][5:4];
    host.shadow_cfg.tolerance = shadow_cfg_word[host.shadow_channel][10:8];
    host.shadow_cfg.length_limit = shadow_cfg_word[host.shadow_channel][23:16];
    host.shadow_cfg.antenna = shadow_cfg_word[host.shadow_channel][25:24];
    host.shadow_cfg.search_range = shadow_search_word[host.shadow_channel][9:0];
    host.shadow_cfg.threshold = shadow_search_word[host.shadow_channel][31:16];
    host.shadow_cfg.sync_word = shadow_sync_word[host.shadow_channel];
    host.shadow_cfg.loop_kp = shadow_loop_word[host.shadow_channel][3:0];
    host.shadow_cfg.loop_ki = shadow_loop_word[host.shadow_channel][7:4];
    host.shadow_cfg.timing_gain = shadow_loop_word[host.shadow_channel][11:8];
    host.shadow_cfg.lock_windows = shadow_loop_word[host.shadow_channel][15:12];
    host.shadow_cfg.combine_span = shadow_loop_word[host.shadow_channel][18:16];
    host.shadow_cfg.aid_enable = shadow_aid_word[host.shadow_channel][AID_ENABLE_BIT];
    host.shadow_cfg.aid_range = shadow_aid_word[host.shadow_channel][13:8];
    host.shadow_cfg.aid_threshold = shadow_aid_word[host.shadow_channel][31:16];
    host.shadow_cfg.aid_frequency = shadow_aid_freq_word[host.shadow_channel];
  end

  // Select read data
  always_comb begin
    read_data = '0;
    if (is_global) begin
      unique case (global_offset)
        A_ID: read_data = ID_VALUE;
        A_CTRL: read_data = ctrl;
        A_GAIN_TARGET: read_data = {16'd0, gain_target};
        A_POWER: read_data = power_level;
        A_GAIN: read_data = {16'd0, gain_level};
        A_IRQ_STATUS: read_data = {14'd0, irq_status};
        A_IRQ_ENABLE: read_data = {14'd0, irq_enable};
        A_COMMIT_MASK: read_data = commit_mask;
        A_EPOCH: read_data = {16'd0, epoch};
        A_MISSED: read_data = missed_count;
        A_OVERFLOWS: read_data = overflow_count;
        A_LATE: read_data = late_count;
        A_POWER_B: read_data = power_level_b;
        A_GAIN_B: read_data = {16'd0, gain_level_b};
        A_TB_STEP_NS: read_data = {24'd0, step_ns};
        A_TB_STEP_FRAC: read_data = step_frac;
        A_TB_NOW_LO: read_data = timebase[31:0];
        A_TB_NOW_HI: read_data = now_high_capture;
        A_TB_LOAD_LO: read_data = load_value[31:0];
        A_TB_LOAD_HI: read_data = load_value[63:32];
        A_TB_CTRL: read_data = {31'd0, load_armed};
        A_PPS_LO: read_data = pps_capture[31:0];
        A_PPS_HI: read_data = pps_capture[63:32];
        A_OVERFLOWS_B: read_data = overflow_b_count;
        A_B_SLIPS: read_data = slip_count;
        A_B_LOSS_FRAMES: read_data = {24'd0, b_loss_frames};
        A_B_STATUS: read_data = {30'd0, b_lost_held, b_enable && b_paired};
        default: read_data = node_read_data;
      endcase
    end else if (is_ring) begin
      unique case (ring_offset)
        R_BASE_LO: read_data = {ring_base[ring_index][31:8], 8'd0};
        R_BASE_HI: read_data = ring_base[ring_index][63:32];
        R_SIZE: read_data = {28'd0, ring_size[ring_index]};
        R_APPLY: read_data = {31'd0, ring_apply_pending[ring_index]};
        R_PRODUCER: read_data = {16'd0, rings.status[ring_index].producer};
        R_CONSUMER: read_data = {16'd0, ring_consumer[ring_index]};
        R_STATUS: begin
          read_data = {
            28'd0,
            rings.status[ring_index].error_response,
            rings.status[ring_index].halted,
            rings.status[ring_index].applied
          };
        end
        R_DROPS: read_data = rings.status[ring_index].drops;
        R_ERROR_LO: read_data = rings.status[ring_index].error_address[31:0];
        R_ERROR_HI: read_data = rings.status[ring_index].error_address[63:32];
        R_COALESCE_COUNT: read_data = {16'd0, ring_coalesce_count[ring_index]};
        R_COALESCE_TIMEOUT: read_data = ring_coalesce_timeout[ring_index];
        R_LAST_PRODUCER: read_data = {16'd0, rings.status[ring_index].last_producer};
        default: read_data = '0;
      endcase
    end else if (is_shadow) begin
      unique case (channel_word)
        3'd0: read_data = shadow_cfg_word[channel_index];
        3'd1: read_data = shadow_search_word[channel_index];
        3'd2: read_data = shadow_sync_word[channel_index];
        3'd3: read_data = shadow_loop_word[channel_index];
        3'd4: read_data = shadow_aid_word[channel_index];
        default: read_data = shadow_aid_freq_word[channel_index];
      endcase
    end else if (is_status) begin
      unique case (channel_word)
        3'd0: read_data = status_data[0];
        3'd1: read_data = status_data[1];
        3'd2: read_data = status_data[2];
        3'd3: read_data = status_data[3];
        3'd4: read_data = status_data[4];
        3'd5: read_data = status_data[5];
        default: read_data = status_data[6];
      endcase
    end
  end

  // Write global registers
  logic        commit_write;
  logic [31:0] ctrl_written;

  // Raise a power block below 1,024 samples to that length, the shortest the DDC's gain follows exactly
  always_comb begin
    ctrl_written = pwdata & CTRL_MASK;
    if (ctrl_written[7:4] < POWER_LOG2_MIN) begin
      ctrl_written[7:4] = POWER_LOG2_MIN;
    end
  end

  assign commit_write = write_access && is_global && (global_offset == A_COMMIT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl <= CTRL_RESET;
      gain_target <= 16'h0800;
      irq_enable <= '0;
      commit_mask <= '0;
      step_ns <= 8'd12;
      step_frac <= 32'h8000_0000;
      load_value <= '0;
      b_loss_frames <= B_LOSS_FRAMES_RESET;
    end else if (write_access && is_global) begin
      unique case (global_offset)
        A_CTRL: ctrl <= ctrl_written;
        A_GAIN_TARGET: gain_target <= pwdata[15:0];
        A_IRQ_ENABLE: irq_enable <= pwdata[IRQ_W-1:0];
        A_COMMIT_MASK: commit_mask <= pwdata;
        A_TB_STEP_NS: step_ns <= pwdata[7:0];
        A_TB_STEP_FRAC: step_frac <= pwdata;
        A_TB_LOAD_LO: load_value[31:0] <= pwdata;
        A_TB_LOAD_HI: load_value[63:32] <= pwdata;
        A_B_LOSS_FRAMES: b_loss_frames <= pwdata[7:0];
        default: ;
      endcase
    end
  end

  assign global_cfg.agc_freeze = ctrl[0];
  assign global_cfg.power_log2 = ctrl[7:4];
  assign global_cfg.dc_shift = ctrl[11:8];
  assign global_cfg.gain_target = gain_target;
  assign global_cfg.b_enable = b_enable;
  assign global_cfg.b_loss_frames = b_loss_frames;
  assign b_enable = ctrl[CTRL_B_ENABLE];

  // Issue commits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch <= '0;
      host.commit_valid <= 1'b0;
      host.commit_mask <= '0;
      host.commit_abort <= 1'b0;
      host.commit_epoch <= '0;
    end else begin
      host.commit_valid <= commit_write;
      if (commit_write) begin
        epoch <= epoch + 1'b1;
        host.commit_mask <= commit_mask;
        host.commit_abort <= pwdata[0];
        host.commit_epoch <= epoch + 1'b1;
      end
    end
  end

  // Lock and unlock shadow words
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked <= '0;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (commit_write && commit_mask[channel]) begin
          locked[channel] <= 1'b1;
        end else if (host.unlock_valid && (host.unlock_channel == CHANNEL_W'(channel)) &&
                     !(host.commit_valid && host.commit_mask[channel])) begin
          locked[channel] <= 1'b0;
        end
      end
    end
  end

  // Write the shadow bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        shadow_cfg_word[channel] <= CFG_RESET;
        shadow_search_word[channel] <= SEARCH_RESET;
        shadow_sync_word[channel] <= SYNC_RESET;
        shadow_loop_word[channel] <= LOOP_RESET;
        shadow_aid_word[channel] <= AID_RESET;
        shadow_aid_freq_word[channel] <= AID_FREQ_RESET;
      end
    end else if (write_access && is_shadow) begin
      unique case (channel_word)
        3'd0: shadow_cfg_word[channel_index] <= pwdata & CFG_MASK;
        3'd1: shadow_search_word[channel_index] <= pwdata & SEARCH_MASK;
        3'd2: shadow_sync_word[channel_index] <= pwdata;
        3'd3: shadow_loop_word[channel_index] <= pwdata & LOOP_MASK;
        3'd4: shadow_aid_word[channel_index] <= pwdata & AID_MASK;
        default: shadow_aid_freq_word[channel_index] <= pwdata;
      endcase
    end else if (load_write) begin
      shadow_aid_word[load_channel][AID_ENABLE_BIT] <= load_fresh;
      if (load_valid) begin
        shadow_aid_freq_word[load_channel] <= load_frequency;
      end
    end
  end

  // Node memory window
  wr_regs_node u_node (
      .clk           (clk),
      .rst_n         (rst_n),
      .access        (access),
      .select        (is_global),
      .pwrite        (pwrite),
      .offset        (global_offset),
      .pwdata        (pwdata),
      .strobe_error  (strobe_error),
      .register_write(write_access && is_global),
      .locked        (locked),
      .now_time      (timebase[NODE_TIME_LSB+:NODE_TIME_W]),
      .node_memory   (node_memory),
      .hit           (node_hit),
      .read_only     (node_read_only),
      .wait_state    (node_wait),
      .load_locked   (load_locked),
      .read_data     (node_read_data),
      .load_write    (load_write),
      .load_channel  (load_channel),
      .load_fresh    (load_fresh),
      .load_valid    (load_valid),
      .load_frequency(load_frequency)
  );

  // Advance the timebase
  wr_regs_timebase u_timebase (
      .clk             (clk),
      .rst_n           (rst_n),
      .pps             (pps),
      .step_ns         (step_ns),
      .step_frac       (step_frac),
      .load_value      (load_value),
      .arm_write       (write_access && is_global && (global_offset == A_TB_CTRL)),
      .arm_value       (pwdata[0]),
      .now_low_read    (read_access && is_global && (global_offset == A_TB_NOW_LO)),
      .timebase        (timebase),
      .load_armed      (load_armed),
      .pps_capture     (pps_capture),
      .now_high_capture(now_high_capture),
      .pps_edge        (pps_edge)
  );

  // Count missed windows, dropped samples and late results
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      missed_count <= '0;
      overflow_count <= '0;
      late_count <= '0;
    end else begin
      if (missed_window && (missed_count != '1)) begin
        missed_count <= missed_count + 1'b1;
      end
      if (overflow_event && (overflow_count != '1)) begin
        overflow_count <= overflow_count + 1'b1;
      end
      if (late_result && (late_count != '1)) begin
        late_count <= late_count + 1'b1;
      end
    end
  end

  // Count antenna B's dropped samples and slips
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_b_count <= '0;
      slip_count <= '0;
    end else begin
      if (overflow_event_b && (overflow_b_count != '1)) begin
        overflow_b_count <= overflow_b_count + 1'b1;
      end
      if (b_slip && (slip_count != '1)) begin
        slip_count <= slip_count + 1'b1;
      end
    end
  end

  // Hold LOST from the loss until B pairs again
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_lost_held <= 1'b0;
      b_paired_previous <= 1'b0;
    end else begin
      b_paired_previous <= b_paired;
      if (!b_enable) begin
        b_lost_held <= 1'b0;
      end else if (b_lost) begin
        b_lost_held <= 1'b1;
      end else if (b_paired && !b_paired_previous) begin
        b_lost_held <= 1'b0;
      end
    end
  end

  // Write ring registers
  logic ring_write;

  assign ring_write = write_access && is_ring;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        ring_base[ring] <= '0;
        ring_size[ring] <= '0;
        ring_consumer[ring] <= '0;
        ring_coalesce_count[ring] <= 16'd1;
        ring_coalesce_timeout[ring] <= '0;
        ring_apply_pending[ring] <= 1'b0;
        rings.apply[ring] <= 1'b0;
        rings.restart[ring] <= 1'b0;
      end
    end else begin
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        rings.apply[ring] <= ring_write && (ring_index == 2'(ring)) && (ring_offset == R_APPLY);
        rings.restart[ring] <= ring_write && (ring_index == 2'(ring)) && (ring_offset == R_RESTART);
        if (rings.status[ring].switched) begin
          ring_apply_pending[ring] <= 1'b0;
          ring_consumer[ring] <= '0;
        end else if (ring_write && (ring_index == 2'(ring))) begin
          unique case (ring_offset)
            R_BASE_LO: ring_base[ring][31:8] <= pwdata[31:8];
            R_BASE_HI: ring_base[ring][63:32] <= pwdata;
            R_SIZE: ring_size[ring] <= pwdata[3:0];
            R_APPLY: ring_apply_pending[ring] <= 1'b1;
            R_CONSUMER: ring_consumer[ring] <= pwdata[RING_INDEX_W-1:0];
            R_COALESCE_COUNT: ring_coalesce_count[ring] <= pwdata[15:0];
            R_COALESCE_TIMEOUT: ring_coalesce_timeout[ring] <= pwdata;
            default: ;
          endcase
        end
      end
    end
  end

  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      rings.cfg[ring].base = {ring_base[ring][63:8], 8'd0};
      rings.cfg[ring].size_log2 = {1'b0, ring_size[ring]};
      rings.cfg[ring].consumer = ring_consumer[ring];
      rings.cfg[ring].coalesce_count = ring_coalesce_count[ring];
      rings.cfg[ring].coalesce_timeout = ring_coalesce_timeout[ring];
    end
  end

  // Collect interrupt sources
  logic [IRQ_W-1:0] irq_set;

  always_comb begin
    irq_set = '0;
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      irq_set[ring]   = rings.status[ring].irq_records;
      irq_set[4+ring] = rings.status[ring].halted && !ring_halted_previous[ring];
      irq_set[8+ring] = (rings.status[ring].drops != ring_drops_previous[ring]);
    end
    irq_set[IRQ_OVERFLOW] = overflow_event;
    irq_set[IRQ_MISSED] = missed_window;
    irq_set[IRQ_PPS] = pps_edge;
    irq_set[IRQ_LATE] = late_result;
    irq_set[IRQ_B_LOST] = b_lost;
    irq_set[IRQ_B_OVERFLOW] = overflow_event_b;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status  <= '0;
      irq_records <= 1'b0;
      irq_events  <= 1'b0;
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        ring_halted_previous[ring] <= 1'b0;
        ring_drops_previous[ring]  <= '0;
      end
    end else begin
      if (write_access && is_global && (global_offset == A_IRQ_STATUS)) begin
        irq_status <= (irq_status & ~pwdata[IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status <= irq_status | irq_set;
      end
      irq_records <= |(irq_status & irq_enable & IRQ_RECORDS_MASK);
      irq_events  <= |(irq_status & irq_enable & IRQ_EVENTS_MASK);
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        ring_halted_previous[ring] <= rings.status[ring].halted;
        ring_drops_previous[ring]  <= rings.status[ring].drops;
      end
    end
  end

endmodule

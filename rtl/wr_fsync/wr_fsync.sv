// Frame sync and soft-symbol buffer

module wr_fsync
  import wr_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          wr_tap_if.sink     taps,
          wr_symbol_if.sink  symbols,
          wr_vitjob_if.fsync jobs,
          wr_event_if.source events
);

  // Buffer geometry
  localparam int unsigned WORD_SYMBOLS = 8;
  localparam int unsigned WORD_W = 9;
  localparam int unsigned NIBBLE_W = 3;
  localparam int unsigned COUNT_W = 12;
  localparam int unsigned LOW_BANK_WORDS = 256;
  localparam int unsigned HIGH_BANK_WORDS = SOFT_BUFFER_SYMBOLS / WORD_SYMBOLS - LOW_BANK_WORDS;
  localparam int unsigned LOW_WORD_W = $clog2(LOW_BANK_WORDS);
  localparam int unsigned HIGH_WORD_W = $clog2(HIGH_BANK_WORDS);
  localparam int unsigned LOW_BANK_DEPTH = NUM_CHANNELS * LOW_BANK_WORDS;
  localparam int unsigned HIGH_BANK_DEPTH = NUM_CHANNELS * HIGH_BANK_WORDS;
  localparam int unsigned LOW_ADDR_W = CHANNEL_W + LOW_WORD_W;
  localparam int unsigned HIGH_ADDR_W = CHANNEL_W + HIGH_WORD_W;
  localparam int unsigned BUFFER_W = SOFT_W * WORD_SYMBOLS;

  // Correlator
  localparam int unsigned SYNC_W = SYNC_SYMBOLS;
  localparam int unsigned TOLERANCE_W = 3;
  localparam int unsigned DISTANCE_W = $clog2(SYNC_W + 1);
  localparam logic [COUNT_W-1:0] SYNC_TEST_COUNT = COUNT_W'(SYNC_SYMBOLS);
  localparam logic [COUNT_W-1:0] NO_SYNC_COUNT = COUNT_W'(NO_SYNC_SYMBOLS);
  localparam logic [COUNT_W-1:0] HEADER_COUNT = COUNT_W'(HEADER_CODED_SYMBOLS);
  localparam logic [COUNT_W-1:0] BUFFER_COUNT = COUNT_W'(SOFT_BUFFER_SYMBOLS);

  // Event fields
  localparam int unsigned EVENT_DATA_W = 64;
  localparam int unsigned EVENT_AUX_W = 32;

  // Queue depths
  localparam int unsigned EVENT_DEPTH = NUM_CHANNELS;
  localparam int unsigned WRITE_DEPTH = 8;
  localparam int unsigned JOB_DEPTH = 4;

  typedef enum logic [1:0] {
    PH_IDLE  = 2'd0,
    PH_HUNT  = 2'd1,
    PH_STORE = 2'd2,
    PH_DONE  = 2'd3
  } phase_e;

  // Token fields kept per channel
  typedef struct packed {
    logic [EPOCH_W-1:0]     epoch;
    logic [SYNC_W-1:0]      sync_word;
    logic [TOLERANCE_W-1:0] tolerance;
    rate_t                  rate;
    logic [CODED_LEN_W-1:0] coded_length;
  } lane_token_t;

  // Correlator and store state per channel
  typedef struct packed {
    phase_e             phase;
    logic [SYNC_W-1:0]  history;
    logic [COUNT_W-1:0] count;
    logic               inverted;
  } lane_sync_t;

  // Symbol fields the correlator uses
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [EPOCH_W-1:0]   epoch;
    logic [SOFT_W-1:0]    soft_value;
    logic [FRAME_W-1:0]   frame;
    logic [STAMP_W-1:0]   stamp;
    logic [NCO_W-1:0]     loop_word;
    logic [ESN0_W-1:0]    esn0;
    logic [SHARE_W-1:0]   b_share;
  } lane_symbol_t;

  // Queued event, packed narrower than event_t
  typedef struct packed {
    event_code_e             code;
    logic [CHANNEL_W-1:0]    channel;
    logic [EPOCH_W-1:0]      epoch;
    logic [FRAME_W-1:0]      frame;
    logic [EVENT_DATA_W-1:0] value;
    logic                    inverted;
  } queued_event_t;

  // Queued buffer write, with the job it releases
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [WORD_W-1:0]    word;
    logic [NIBBLE_W-1:0]  nibble;
    logic [SOFT_W-1:0]    value;
    logic                 header_job;
    logic                 frame_job;
    logic [EPOCH_W-1:0]   epoch;
    logic [FRAME_W-1:0]   frame;
    logic [STEP_W-1:0]    steps;
  } buffer_write_t;

  localparam int unsigned EVENT_W = $bits(queued_event_t);
  localparam int unsigned WRITE_W = $bits(buffer_write_t);
  localparam int unsigned JOB_W = $bits(vit_job_t);

  // Count differing bits
  function automatic logic [DISTANCE_W-1:0] popcount(input logic [SYNC_W-1:0] bits);
    logic [DISTANCE_W-1:0] total;
    total = '0;
    for (int i = 0; i < SYNC_W; i++) begin
      total = total + DISTANCE_W'(bits[i]);
    end
    return total;
  endfunction

  // Negate a soft symbol, saturating -8 to +7
  function automatic logic [SOFT_W-1:0] negate_soft(input logic [SOFT_W-1:0] value);
    if (value == {1'b1, {(SOFT_W - 1) {1'b0}}}) begin
      return {1'b0, {(SOFT_W - 1) {1'b1}}};
    end
    return -value;
  endfunction

  lane_token_t                               token_table          [NUM_CHANNELS];
  lane_sync_t                                sync_table           [NUM_CHANNELS];
  logic          [         NUM_CHANNELS-1:0] owner;

  // Input registers
  logic                                      tap_valid_q;
  logic          [            CHANNEL_W-1:0] tap_channel_q;
  chan_state_e                               tap_state_q;
  logic                                      tap_first_q;
  lane_token_t                               tap_fields_q;
  logic                                      symbol_valid_q;
  lane_symbol_t                              symbol_q;

  // Correlation stage
  lane_sync_t                                lane_sync;
  logic          [               SYNC_W-1:0] lane_history;
  logic                                      corr_valid;
  logic          [            CHANNEL_W-1:0] corr_channel;
  phase_e                                    corr_phase;
  logic          [               SYNC_W-1:0] corr_history;
  logic          [           DISTANCE_W-1:0] corr_distance;
  logic          [              COUNT_W-1:0] corr_count;
  logic          [              COUNT_W-1:0] corr_coded_length;
  logic          [          TOLERANCE_W-1:0] corr_tolerance;
  logic                                      corr_inverted;
  logic          [               SOFT_W-1:0] corr_soft;
  logic          [              STAMP_W-1:0] corr_sync_stamp;
  logic          [              EPOCH_W-1:0] corr_epoch;
  logic          [              FRAME_W-1:0] corr_frame;
  logic          [                NCO_W-1:0] corr_loop_word;
  logic          [               ESN0_W-1:0] corr_esn0;
  logic          [              SHARE_W-1:0] corr_b_share;

  // Decision stage
  logic                                      decide_sync;
  logic                                      decide_inverted_sync;
  logic                                      decide_no_sync;
  logic                                      decide_busy;
  logic                                      decide_store;
  logic                                      decide_complete;
  logic                                      decide_buffer_full;
  logic          [               SOFT_W-1:0] decide_value;
  lane_sync_t                                decide_next;
  logic                                      decide_write;

  // Queues
  logic                                      event_found;
  queued_event_t                             event_built;
  logic                                      event_push;
  queued_event_t                             event_in;
  queued_event_t                             event_out;
  logic                                      event_out_valid;
  logic                                      write_push;
  buffer_write_t                             write_in;
  buffer_write_t                             write_head;
  logic                                      write_head_valid;
  logic                                      write_pop;
  logic                                      job_push;
  logic                                      job_ready_in;
  vit_job_t                                  job_in;

  // Queue levels, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      event_room;
  logic          [$clog2(EVENT_DEPTH+1)-1:0] event_count;
  logic                                      write_room;
  logic          [$clog2(WRITE_DEPTH+1)-1:0] write_count;
  logic          [  $clog2(JOB_DEPTH+1)-1:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Buffer ports
  logic                                      read_high;
  logic                                      read_valid_q;
  logic                                      read_high_q;
  logic                                      read_return_valid;
  logic          [             BUFFER_W-1:0] read_return_data;
  logic                                      write_high;
  logic                                      write_blocked;
  logic          [  SOFT_W*WORD_SYMBOLS-1:0] write_data;
  logic          [  SOFT_W*WORD_SYMBOLS-1:0] write_mask;
  logic                                      low_en;
  logic                                      low_we;
  logic          [           LOW_ADDR_W-1:0] low_addr;
  logic          [             BUFFER_W-1:0] low_rdata;
  logic                                      high_en;
  logic                                      high_we;
  logic          [          HIGH_ADDR_W-1:0] high_addr;
  logic          [             BUFFER_W-1:0] high_rdata;

  // Register the lane inputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_valid_q    <= 1'b0;
      symbol_valid_q <= 1'b0;
    end else begin
      tap_valid_q    <= taps.valid;
      symbol_valid_q <= symbols.valid;
    end
  end

  always_ff @(posedge clk) begin
    tap_channel_q             <= taps.token.channel;
    tap_state_q               <= taps.token.state;
    tap_first_q               <= taps.token.first;
    tap_fields_q.epoch        <= taps.token.epoch;
    tap_fields_q.sync_word    <= taps.token.cfg.sync_word;
    tap_fields_q.tolerance    <= taps.token.cfg.tolerance;
    tap_fields_q.rate         <= taps.token.cfg.rate;
    tap_fields_q.coded_length <= taps.token.coded_length;
    symbol_q.channel          <= symbols.symbol.channel;
    symbol_q.epoch            <= symbols.symbol.epoch;
    symbol_q.soft_value       <= symbols.symbol.soft_value;
    symbol_q.frame            <= symbols.symbol.frame;
    symbol_q.stamp            <= symbols.symbol.stamp;
    symbol_q.loop_word        <= symbols.symbol.loop_word;
    symbol_q.esn0             <= symbols.symbol.esn0;
    symbol_q.b_share          <= symbols.symbol.b_share;
  end

  // Bypass the decision stage for back-to-back symbols of one channel
  assign lane_sync = (decide_write && (corr_channel == symbol_q.channel))
      ? decide_next : sync_table[symbol_q.channel];
  assign lane_history = {lane_sync.history[SYNC_W-2:0], symbol_q.soft_value[SOFT_W-1]};

  // Correlate the newest 32 decisions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_valid <= 1'b0;
    end else begin
      corr_valid <= symbol_valid_q && (lane_sync.phase inside {PH_HUNT, PH_STORE})
          && (symbol_q.epoch == token_table[symbol_q.channel].epoch);
    end
  end

  always_ff @(posedge clk) begin
    corr_channel <= symbol_q.channel;
    corr_phase <= lane_sync.phase;
    corr_history <= lane_history;
    corr_distance <= popcount(lane_history ^ token_table[symbol_q.channel].sync_word);
    corr_count <= lane_sync.count + 1'b1;
    corr_coded_length <= token_table[symbol_q.channel].coded_length;
    corr_tolerance <= token_table[symbol_q.channel].tolerance;
    corr_inverted <= lane_sync.inverted;
    corr_soft <= symbol_q.soft_value;
    corr_sync_stamp <= symbol_q.stamp - STAMP_W'(chain_delay_ns(
        token_table[symbol_q.channel].rate
    ));
    corr_epoch <= symbol_q.epoch;
    corr_frame <= symbol_q.frame;
    corr_loop_word <= symbol_q.loop_word;
    corr_esn0 <= symbol_q.esn0;
    corr_b_share <= symbol_q.b_share;
  end

  // Decide sync, store and completion
  always_comb begin
    logic hunting;
    logic storing;
    logic tested;

    hunting = corr_valid && (corr_phase == PH_HUNT);
    storing = corr_valid && (corr_phase == PH_STORE);
    tested = hunting && (corr_count >= SYNC_TEST_COUNT);
    decide_sync = tested && (corr_distance <= DISTANCE_W'(corr_tolerance));
    decide_inverted_sync = tested
        && (corr_distance >= DISTANCE_W'(SYNC_SYMBOLS) - DISTANCE_W'(corr_tolerance));
    decide_busy = (decide_sync || decide_inverted_sync) && owner[corr_channel];
    decide_no_sync       = hunting && !decide_sync && !decide_inverted_sync
        && (corr_count == NO_SYNC_COUNT);
    decide_store = storing;
    decide_complete = storing && (corr_coded_length != '0) && (corr_count >= corr_coded_length);
    decide_buffer_full = storing && (corr_count == BUFFER_COUNT);
    decide_value = corr_inverted ? negate_soft(corr_soft) : corr_soft;

    // Next correlator state
    decide_next = sync_table[corr_channel];
    decide_next.history = corr_history;
    decide_next.count = corr_count;
    if (decide_busy || decide_no_sync) begin
      decide_next.phase = PH_IDLE;
    end else if (decide_sync || decide_inverted_sync) begin
      decide_next.phase    = PH_STORE;
      decide_next.count    = '0;
      decide_next.inverted = decide_inverted_sync;
    end else if (decide_complete || decide_buffer_full) begin
      decide_next.phase = PH_DONE;
    end
    decide_write = hunting || storing;
  end

  // Update the per-channel tables
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        token_table[c] <= '0;
        sync_table[c]  <= '0;
      end
      owner <= '0;
    end else begin
      if (decide_write) begin
        sync_table[corr_channel] <= decide_next;
      end

      // Take the slot token; a first slot restarts the channel
      if (tap_valid_q) begin
        token_table[tap_channel_q] <= tap_fields_q;
        if (tap_first_q && (tap_state_q != ST_FRAME)) begin
          sync_table[tap_channel_q].phase    <= (tap_state_q == ST_TRACK) ? PH_HUNT : PH_IDLE;
          sync_table[tap_channel_q].history  <= '0;
          sync_table[tap_channel_q].count    <= '0;
          sync_table[tap_channel_q].inverted <= 1'b0;
        end
      end

      // Release before setting, so a new frame wins over an old release
      if (jobs.release_valid) begin
        owner[jobs.release_channel] <= 1'b0;
      end
      if (decide_complete) begin
        owner[corr_channel] <= 1'b1;
      end
    end
  end

  // Build the event
  always_comb begin
    event_found          = decide_sync || decide_inverted_sync || decide_no_sync || decide_complete;
    event_built.channel  = corr_channel;
    event_built.epoch    = corr_epoch;
    event_built.frame    = corr_frame;
    event_built.inverted = decide_inverted_sync;
    event_built.value    = corr_sync_stamp;
    if (decide_busy) begin
      event_built.code = EV_BUSY;
    end else if (decide_sync || decide_inverted_sync) begin
      event_built.code = EV_SYNC;
    end else if (decide_no_sync) begin
      event_built.code = EV_NO_SYNC;
    end else begin
      event_built.code  = EV_FRAME_COMPLETE;
      event_built.value = EVENT_DATA_W'({corr_b_share, corr_esn0, corr_loop_word});
    end
  end

  // Register the event ahead of the queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_push <= 1'b0;
    end else begin
      event_push <= event_found;
    end
  end

  always_ff @(posedge clk) begin
    event_in <= event_built;
  end

  // Queue events for wr_ctx
  wr_fifo #(
      .WIDTH(EVENT_W),
      .DEPTH(EVENT_DEPTH)
  ) u_event_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (event_push),
      .in_ready (event_room),
      .in_data  (event_in),
      .out_valid(event_out_valid),
      .out_ready(events.ready),
      .out_data (event_out),
      .count    (event_count)
  );

  // Unpack the head event
  always_comb begin
    events.valid              = event_out_valid;
    events.event_word         = '0;
    events.event_word.code    = event_out.code;
    events.event_word.channel = event_out.channel;
    events.event_word.epoch   = event_out.epoch;
    events.event_word.frame   = event_out.frame;
    if (event_out.code == EV_FRAME_COMPLETE) begin
      events.event_word.data = EVENT_DATA_W'(event_out.value[NCO_W-1:0]);
      events.event_word.aux  = EVENT_AUX_W'(event_out.value[NCO_W+:ESN0_W+SHARE_W]);
    end else if (event_out.code == EV_SYNC) begin
      events.event_word.data   = event_out.value;
      events.event_word.aux[0] = event_out.inverted;
    end
  end

  // Queue the symbol write and the job it completes
  always_comb begin
    write_push = decide_store;
    write_in.channel = corr_channel;
    write_in.word = WORD_W'((corr_count - 1'b1) >> NIBBLE_W);
    write_in.nibble = NIBBLE_W'(corr_count - 1'b1);
    write_in.value = decide_value;
    write_in.header_job = (corr_count == HEADER_COUNT);
    write_in.frame_job = decide_complete;
    write_in.epoch = corr_epoch;
    write_in.frame = corr_frame;
    write_in.steps      = (corr_count == HEADER_COUNT) ? STEP_W'(HEADER_STEPS)
        : STEP_W'(corr_coded_length >> 1);
  end

  wr_fifo #(
      .WIDTH(WRITE_W),
      .DEPTH(WRITE_DEPTH)
  ) u_write_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_push),
      .in_ready (write_room),
      .in_data  (write_in),
      .out_valid(write_head_valid),
      .out_ready(write_pop),
      .out_data (write_head),
      .count    (write_count)
  );

  // Reads take their bank in the cycle of rd_en, and the word is registered on return
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q      <= 1'b0;
      read_return_valid <= 1'b0;
    end else begin
      read_valid_q      <= jobs.rd_en;
      read_return_valid <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    read_high_q <= read_high;
    if (read_valid_q) begin
      read_return_data <= read_high_q ? high_rdata : low_rdata;
    end
  end

  assign read_high = jobs.rd_word[WORD_W-1];
  assign write_high = write_head.word[WORD_W-1];
  assign write_blocked = jobs.rd_en && (read_high == write_high);
  assign write_pop     = write_head_valid && !write_blocked
      && (!(write_head.header_job || write_head.frame_job) || job_ready_in);
  assign write_data = {WORD_SYMBOLS{write_head.value}};
  assign write_mask    = {{(SOFT_W * (WORD_SYMBOLS - 1)) {1'b0}}, {SOFT_W{1'b1}}}
      << (SOFT_W * write_head.nibble);

  // Low bank holds words 0 to 255 of every channel
  always_comb begin
    low_en = (jobs.rd_en && !read_high) || (write_pop && !write_high);
    low_we = !(jobs.rd_en && !read_high);
    low_addr = (jobs.rd_en && !read_high)
        ? {jobs.rd_channel, jobs.rd_word[LOW_WORD_W-1:0]}
        : {write_head.channel, write_head.word[LOW_WORD_W-1:0]};
  end

  wr_ram_1p #(
      .WIDTH(BUFFER_W),
      .DEPTH(LOW_BANK_DEPTH)
  ) u_low_bank (
      .clk  (clk),
      .en   (low_en),
      .we   (low_we),
      .addr (low_addr),
      .wdata(write_data),
      .wmask(write_mask),
      .rdata(low_rdata)
  );

  // High bank holds words 256 to 287
  always_comb begin
    high_en = (jobs.rd_en && read_high) || (write_pop && write_high);
    high_we = !(jobs.rd_en && read_high);
    high_addr = (jobs.rd_en && read_high)
        ? {jobs.rd_channel, jobs.rd_word[HIGH_WORD_W-1:0]}
        : {write_head.channel, write_head.word[HIGH_WORD_W-1:0]};
  end

  wr_ram_1p #(
      .WIDTH(BUFFER_W),
      .DEPTH(HIGH_BANK_DEPTH)
  ) u_high_bank (
      .clk  (clk),
      .en   (high_en),
      .we   (high_we),
      .addr (high_addr),
      .wdata(write_data),
      .wmask(write_mask),
      .rdata(high_rdata)
  );

  assign jobs.rd_valid = read_return_valid;
  assign jobs.rd_data  = read_return_data;

  // Post the job once its last symbol is in the buffer
  always_comb begin
    job_push        = write_pop && (write_head.header_job || write_head.frame_job);
    job_in.channel  = write_head.channel;
    job_in.epoch    = write_head.epoch;
    job_in.is_frame = write_head.frame_job;
    job_in.steps    = write_head.steps;
    job_in.frame    = write_head.frame;
  end

  wr_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_push),
      .in_ready (job_ready_in),
      .in_data  (job_in),
      .out_valid(jobs.job_valid),
      .out_ready(jobs.job_ready),
      .out_data (jobs.job),
      .count    (job_count)
  );

endmodule

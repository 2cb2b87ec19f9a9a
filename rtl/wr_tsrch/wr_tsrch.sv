// Symbol timing search

module wr_tsrch
  import wr_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          wr_tap_if.sink     taps,
          wr_event_if.source events
);

  // Sample counts, in tap samples
  localparam int unsigned SETTLE_SAMPLES = TAP_SAMPLES_PER_SYMBOL;
  localparam int unsigned NO_TIMING_SAMPLES = NO_TIMING_SYMBOLS * TAP_SAMPLES_PER_SYMBOL;

  // Contrast test from the third block on
  localparam int unsigned CONTRAST_SHIFT = 8;
  localparam int unsigned MIN_BLOCKS = 3;

  // Word widths
  localparam int unsigned OFFSET_W = 4;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned COUNT_W = 11;
  localparam int unsigned BLOCK_W = 5;
  localparam int unsigned POSITION_W = 6;
  localparam int unsigned MOVING_W = TAP_W + 4;
  localparam int unsigned SQUARE_W = 2 * TAP_W;
  localparam int unsigned ENERGY_SHIFT = 6;
  localparam int unsigned LANE_ENERGY_W = 26;
  localparam int unsigned ENERGY_W = LANE_ENERGY_W + 1;
  localparam int unsigned PARTIAL_W = ENERGY_W + 2;
  localparam int unsigned TOTAL_W = PARTIAL_W + 3;
  localparam int unsigned SUM_W = TOTAL_W + 4;
  localparam int unsigned TEST_W = SUM_W + 5;
  localparam int unsigned OFFSET_ADDR_W = CHANNEL_W + OFFSET_W;
  localparam int unsigned BLOCK_ADDR_W = CHANNEL_W + OFFSET_W + SLOT_W;
  localparam int unsigned EVENT_COUNT_W = $clog2(NUM_CHANNELS + 1);

  // Channel context, one word per channel
  typedef struct packed {
    logic signed [MOVING_W-1:0] moving_i;
    logic signed [MOVING_W-1:0] moving_q;
    logic [TOTAL_W-1:0]         best;
    logic [OFFSET_W-1:0]        best_offset;
    logic [SUM_W-1:0]           energy_sum;
  } channel_ctx_t;

  // Offset context, one word per channel and offset
  typedef struct packed {
    logic signed [TAP_W-1:0] history_i;
    logic signed [TAP_W-1:0] history_q;
    logic [PARTIAL_W-1:0]    partial;
    logic [TOTAL_W-1:0]      total;
  } offset_ctx_t;

  // Lane 1 context, kept apart so that only channels that weight lane 1 touch it
  typedef struct packed {
    logic signed [MOVING_W-1:0] moving_i;
    logic signed [MOVING_W-1:0] moving_q;
  } lane1_channel_ctx_t;

  typedef struct packed {
    logic signed [TAP_W-1:0] history_i;
    logic signed [TAP_W-1:0] history_q;
  } lane1_offset_ctx_t;

  localparam int unsigned CHANNEL_CTX_W = $bits(channel_ctx_t);
  localparam int unsigned OFFSET_CTX_W = $bits(offset_ctx_t);
  localparam int unsigned LANE1_CHANNEL_CTX_W = $bits(lane1_channel_ctx_t);
  localparam int unsigned LANE1_OFFSET_CTX_W = $bits(lane1_offset_ctx_t);

  // Queued event
  typedef struct packed {
    logic                 timing_pass;
    logic [CHANNEL_W-1:0] channel;
    logic [EPOCH_W-1:0]   epoch;
    logic [FRAME_W-1:0]   frame;
    logic [OFFSET_W-1:0]  offset;
  } event_entry_t;

  // Lane weights of the sample: which energies count and their shifts
  typedef struct packed {
    logic                               lane1_used;
    logic [LANES-1:0]                   take;
    logic [LANES-1:0][LANE_SHIFT_W-1:0] shift;
  } weight_t;

  // Pipeline tag, carried from the tap to the write stage
  typedef struct packed {
    logic [CHANNEL_W-1:0]    channel;
    logic [EPOCH_W-1:0]      epoch;
    logic [FRAME_W-1:0]      frame;
    logic [COUNT_W-1:0]      count;
    logic signed [TAP_W-1:0] sample_i;
    logic signed [TAP_W-1:0] sample_q;
    weight_t                 weight;
  } tag_t;

  // Lane 1 sample, carried only for channels that weight the lane
  typedef struct packed {
    logic signed [TAP_W-1:0] sample_i;
    logic signed [TAP_W-1:0] sample_q;
  } lane1_sample_t;

  // Position of the sample in the block sums
  typedef struct packed {
    logic                  settled;
    logic                  completes;
    logic [POSITION_W-1:0] position;
    logic [BLOCK_W-1:0]    block;
  } place_t;

  // Per-channel search flags and sample counts
  logic               [       NUM_CHANNELS-1:0] searching;
  logic               [       NUM_CHANNELS-1:0] fresh;
  logic               [            COUNT_W-1:0] sample_count         [NUM_CHANNELS];

  // Input decode
  logic                                         tap_first_timing;
  logic                                         tap_searching;
  logic                                         tap_fresh;
  logic                                         tap_accept;
  logic                                         tap_combined;
  logic               [            COUNT_W-1:0] tap_count;
  logic               [            COUNT_W-1:0] tap_relative;
  logic               [             SLOT_W-1:0] tap_oldest_slot;
  logic               [                    3:0] tap_blocks_in_sum;
  place_t                                       tap_place;
  weight_t                                      tap_weight;
  lane1_sample_t                                tap_lane1;

  // Stage registers
  logic                                         s1_valid;
  logic                                         s1_fresh;
  logic               [                    3:0] s1_blocks_in_sum;
  tag_t                                         s1_tag;
  place_t                                       s1_place;

  logic                                         s2_valid;
  tag_t                                         s2_tag;
  place_t                                       s2_place;
  channel_ctx_t                                 s2_channel;
  offset_ctx_t                                  s2_offset;
  logic               [          PARTIAL_W-1:0] s2_oldest;

  logic                                         s3_valid;
  tag_t                                         s3_tag;
  place_t                                       s3_place;
  channel_ctx_t                                 s3_channel;
  logic               [          PARTIAL_W-1:0] s3_partial;
  logic               [            TOTAL_W-1:0] s3_total;
  logic               [          PARTIAL_W-1:0] s3_oldest;
  logic signed        [              TAP_W-1:0] s3_reduced_i;
  logic signed        [              TAP_W-1:0] s3_reduced_q;

  logic                                         s4_valid;
  tag_t                                         s4_tag;
  place_t                                       s4_place;
  channel_ctx_t                                 s4_channel;
  logic               [          PARTIAL_W-1:0] s4_partial;
  logic               [            TOTAL_W-1:0] s4_total;
  logic               [          PARTIAL_W-1:0] s4_oldest;

  logic                                         s5_valid;
  tag_t                                         s5_tag;
  place_t                                       s5_place;
  channel_ctx_t                                 s5_channel;
  logic               [          PARTIAL_W-1:0] s5_partial_read;
  logic               [            TOTAL_W-1:0] s5_total_read;
  logic               [          PARTIAL_W-1:0] s5_oldest;

  // Lane 1 stages
  lane1_sample_t                                s1_lane1;
  lane1_sample_t                                s2_lane1;
  lane1_channel_ctx_t                           s2_lane1_channel;
  lane1_offset_ctx_t                            s2_lane1_offset;
  lane1_channel_ctx_t                           s3_lane1_channel;
  lane1_offset_ctx_t                            s3_lane1_offset;
  logic signed        [              TAP_W-1:0] s3_lane1_reduced_i;
  logic signed        [              TAP_W-1:0] s3_lane1_reduced_q;

  logic                                         s6_valid;
  logic               [          CHANNEL_W-1:0] s6_channel_id;
  logic               [            EPOCH_W-1:0] s6_epoch;
  logic               [            FRAME_W-1:0] s6_frame;
  logic               [            COUNT_W-1:0] s6_count;
  channel_ctx_t                                 s6_channel;
  offset_ctx_t                                  s6_offset;
  logic               [           OFFSET_W-1:0] s6_offset_index;
  logic                                         s6_completes;
  logic                                         s6_testable;
  logic               [             SLOT_W-1:0] s6_slot;

  // RAM reads
  channel_ctx_t                                 channel_read;
  offset_ctx_t                                  offset_read;
  logic               [          PARTIAL_W-1:0] ring_read;
  lane1_channel_ctx_t                           lane1_channel_read;
  lane1_offset_ctx_t                            lane1_offset_read;

  // Moving sum
  logic signed        [              TAP_W-1:0] s2_old_i;
  logic signed        [              TAP_W-1:0] s2_old_q;
  logic signed        [           MOVING_W-1:0] s2_moving_i;
  logic signed        [           MOVING_W-1:0] s2_moving_q;
  logic signed        [              TAP_W-1:0] s2_lane1_old_i;
  logic signed        [              TAP_W-1:0] s2_lane1_old_q;
  logic signed        [           MOVING_W-1:0] s2_lane1_moving_i;
  logic signed        [           MOVING_W-1:0] s2_lane1_moving_q;

  // Energy
  logic signed        [           SQUARE_W-1:0] square_i;
  logic signed        [           SQUARE_W-1:0] square_q;
  logic signed        [           SQUARE_W-1:0] lane1_square_i;
  logic signed        [           SQUARE_W-1:0] lane1_square_q;
  logic               [             SQUARE_W:0] power;
  logic               [             SQUARE_W:0] lane1_power;
  logic               [      LANE_ENERGY_W-1:0] lane0_energy;
  logic               [      LANE_ENERGY_W-1:0] lane1_energy;
  logic               [      LANE_ENERGY_W-1:0] lane0_weighted;
  logic               [      LANE_ENERGY_W-1:0] lane1_weighted;
  logic               [           ENERGY_W-1:0] energy;
  logic               [          PARTIAL_W-1:0] s5_partial;
  logic               [            TOTAL_W-1:0] s5_total;
  logic               [            TOTAL_W-1:0] s5_best;
  logic               [           OFFSET_W-1:0] s5_best_offset;
  logic               [              SUM_W-1:0] s5_energy_sum;
  logic                                         s5_testable;

  // Test and write-back
  logic               [             TEST_W-1:0] test_best;
  logic               [             TEST_W-1:0] test_base;
  logic               [             TEST_W-1:0] test_sum;
  logic                                         timing_pass;
  logic                                         no_timing;
  logic                                         search_done;
  event_entry_t                                 event_entry;
  event_entry_t                                 event_head;
  logic                                         event_push;
  // verilator lint_off UNUSEDSIGNAL
  // The queue cannot fill, which the checker asserts, so its ready and count are not read here.
  logic                                         event_ready;
  logic               [      EVENT_COUNT_W-1:0] event_count;
  // verilator lint_on UNUSEDSIGNAL

  // RAM ports
  logic               [      OFFSET_ADDR_W-1:0] offset_read_addr;
  logic               [      OFFSET_ADDR_W-1:0] offset_write_addr;
  logic               [       BLOCK_ADDR_W-1:0] ring_read_addr;
  logic               [       BLOCK_ADDR_W-1:0] ring_write_addr;
  // verilator lint_off UNUSEDSIGNAL
  // The write ports of the context RAMs never read.
  logic               [      CHANNEL_CTX_W-1:0] channel_unused;
  logic               [       OFFSET_CTX_W-1:0] offset_unused;
  logic               [          PARTIAL_W-1:0] ring_unused;
  logic               [LANE1_CHANNEL_CTX_W-1:0] lane1_channel_unused;
  logic               [ LANE1_OFFSET_CTX_W-1:0] lane1_offset_unused;
  // verilator lint_on UNUSEDSIGNAL

  // Decode the tap
  assign tap_first_timing = taps.token.first && (taps.token.state == ST_TIMING);
  assign tap_searching = taps.token.first ? tap_first_timing : searching[taps.token.channel];
  assign tap_fresh = tap_first_timing || fresh[taps.token.channel];
  assign tap_accept = taps.valid && taps.track_valid && (taps.token.state == ST_TIMING) &&
      tap_searching;

  // Place the sample: block b covers samples 16 + 64 b to 79 + 64 b
  assign tap_count = tap_fresh ? '0 : sample_count[taps.token.channel];
  assign tap_relative = tap_count - COUNT_W'(SETTLE_SAMPLES);
  assign tap_blocks_in_sum = {1'b0, taps.token.cfg.timing_block, 1'b0} + 4'd2;
  assign tap_oldest_slot = tap_relative[POSITION_W+SLOT_W-1:POSITION_W] -
      SLOT_W'(tap_blocks_in_sum);
  assign tap_place.settled = (tap_count >= COUNT_W'(SETTLE_SAMPLES));
  assign tap_place.completes = tap_place.settled &&
      (tap_relative[POSITION_W-1:POSITION_W-2] == 2'b11);
  assign tap_place.position = tap_relative[POSITION_W-1:0];
  assign tap_place.block = tap_relative[COUNT_W-1:POSITION_W];
  assign offset_read_addr = {taps.token.channel, tap_count[OFFSET_W-1:0]};
  assign ring_read_addr = {taps.token.channel, tap_count[OFFSET_W-1:0], tap_oldest_slot};

  // Weigh the lanes of a combined channel, lane 1 only in slots with B present
  assign tap_combined = (taps.token.cfg.antenna == ANTENNA_COMBINED);
  assign tap_weight.lane1_used = tap_combined && taps.token.lane_weighted[1];
  assign tap_weight.take[0] = !tap_combined || taps.token.lane_weighted[0];
  assign tap_weight.take[1] = tap_weight.lane1_used && taps.lane1_valid;
  assign tap_weight.shift = tap_combined ? taps.token.lane_shift : '0;

  // Take an absent lane 1 sample as zero, so no stale tap enters its moving sum
  assign tap_lane1.sample_i = taps.lane1_valid ? taps.lane1_track_i : '0;
  assign tap_lane1.sample_q = taps.lane1_valid ? taps.lane1_track_q : '0;

  // Track the search flags of each channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      searching <= '0;
      fresh     <= '0;
    end else begin
      if (search_done) begin
        searching[s6_channel_id] <= 1'b0;
      end
      if (taps.valid && taps.token.first) begin
        searching[taps.token.channel] <= tap_first_timing;
        fresh[taps.token.channel]     <= tap_first_timing;
      end
      if (tap_accept) begin
        fresh[taps.token.channel] <= 1'b0;
      end
    end
  end

  // Count each channel's samples
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_count <= '{default: '0};
    end else if (s6_valid) begin
      sample_count[s6_channel_id] <= s6_count;
    end
  end

  // Stage 1: register the tap and read the context words
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= tap_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (tap_accept) begin
      s1_fresh         <= tap_fresh;
      s1_blocks_in_sum <= tap_blocks_in_sum;
      s1_place         <= tap_place;
      s1_tag.channel   <= taps.token.channel;
      s1_tag.epoch     <= taps.token.epoch;
      s1_tag.frame     <= taps.token.frame;
      s1_tag.count     <= tap_count;
      s1_tag.sample_i  <= taps.track_i;
      s1_tag.sample_q  <= taps.track_q;
      s1_tag.weight    <= tap_weight;
    end
    if (tap_accept && tap_weight.lane1_used) begin
      s1_lane1 <= tap_lane1;
    end
  end

  wr_ram_2p #(
      .WIDTH(CHANNEL_CTX_W),
      .DEPTH(NUM_CHANNELS)
  ) u_channel_ram (
      .clk    (clk),
      .a_en   (tap_accept),
      .a_we   (1'b0),
      .a_addr (taps.token.channel),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata(channel_read),
      .b_en   (s6_valid),
      .b_we   (1'b1),
      .b_addr (s6_channel_id),
      .b_wdata(s6_channel),
      .b_wmask('1),
      .b_rdata(channel_unused)
  );

  wr_ram_2p #(
      .WIDTH(OFFSET_CTX_W),
      .DEPTH(NUM_CHANNELS * TAP_SAMPLES_PER_SYMBOL)
  ) u_offset_ram (
      .clk    (clk),
      .a_en   (tap_accept),
      .a_we   (1'b0),
      .a_addr (offset_read_addr),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata(offset_read),
      .b_en   (s6_valid),
      .b_we   (1'b1),
      .b_addr (offset_write_addr),
      .b_wdata(s6_offset),
      .b_wmask('1),
      .b_rdata(offset_unused)
  );

  wr_ram_2p #(
      .WIDTH(PARTIAL_W),
      .DEPTH(NUM_CHANNELS * TAP_SAMPLES_PER_SYMBOL * (1 << SLOT_W))
  ) u_ring_ram (
      .clk    (clk),
      .a_en   (tap_accept),
      .a_we   (1'b0),
      .a_addr (ring_read_addr),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata(ring_read),
      .b_en   (s6_valid && s6_completes),
      .b_we   (1'b1),
      .b_addr (ring_write_addr),
      .b_wdata(s6_offset.partial),
      .b_wmask('1),
      .b_rdata(ring_unused)
  );

  // Lane 1 words are read with the others and written back from stage 3
  wr_ram_2p #(
      .WIDTH(LANE1_CHANNEL_CTX_W),
      .DEPTH(NUM_CHANNELS)
  ) u_lane1_channel_ram (
      .clk    (clk),
      .a_en   (tap_accept && tap_weight.lane1_used),
      .a_we   (1'b0),
      .a_addr (taps.token.channel),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata(lane1_channel_read),
      .b_en   (s3_valid && s3_tag.weight.lane1_used),
      .b_we   (1'b1),
      .b_addr (s3_tag.channel),
      .b_wdata(s3_lane1_channel),
      .b_wmask('1),
      .b_rdata(lane1_channel_unused)
  );

  wr_ram_2p #(
      .WIDTH(LANE1_OFFSET_CTX_W),
      .DEPTH(NUM_CHANNELS * TAP_SAMPLES_PER_SYMBOL)
  ) u_lane1_offset_ram (
      .clk    (clk),
      .a_en   (tap_accept && tap_weight.lane1_used),
      .a_we   (1'b0),
      .a_addr (offset_read_addr),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata(lane1_offset_read),
      .b_en   (s3_valid && s3_tag.weight.lane1_used),
      .b_we   (1'b1),
      .b_addr ({s3_tag.channel, s3_tag.count[OFFSET_W-1:0]}),
      .b_wdata(s3_lane1_offset),
      .b_wmask('1),
      .b_rdata(lane1_offset_unused)
  );

  // Stage 2: register the context as it leaves the RAMs, zero for a fresh search
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_tag     <= s1_tag;
      s2_place   <= s1_place;
      s2_channel <= s1_fresh ? '0 : channel_read;
      s2_offset  <= offset_read;
      s2_oldest  <= (s1_place.block >= BLOCK_W'(s1_blocks_in_sum)) ? ring_read : '0;
    end
    if (s1_valid && s1_tag.weight.lane1_used) begin
      s2_lane1         <= s1_lane1;
      s2_lane1_channel <= s1_fresh ? '0 : lane1_channel_read;
      s2_lane1_offset  <= lane1_offset_read;
    end
  end

  // Stage 3: slide the 16-sample sums, whose history is empty for the first 16 samples
  assign s2_old_i = s2_place.settled ? s2_offset.history_i : '0;
  assign s2_old_q = s2_place.settled ? s2_offset.history_q : '0;
  assign s2_moving_i = s2_channel.moving_i + MOVING_W'(s2_tag.sample_i) - MOVING_W'(s2_old_i);
  assign s2_moving_q = s2_channel.moving_q + MOVING_W'(s2_tag.sample_q) - MOVING_W'(s2_old_q);
  assign s2_lane1_old_i = s2_place.settled ? s2_lane1_offset.history_i : '0;
  assign s2_lane1_old_q = s2_place.settled ? s2_lane1_offset.history_q : '0;
  assign s2_lane1_moving_i = s2_lane1_channel.moving_i + MOVING_W'(s2_lane1.sample_i) -
      MOVING_W'(s2_lane1_old_i);
  assign s2_lane1_moving_q = s2_lane1_channel.moving_q + MOVING_W'(s2_lane1.sample_q) -
      MOVING_W'(s2_lane1_old_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_tag              <= s2_tag;
      s3_place            <= s2_place;
      s3_channel          <= s2_channel;
      s3_channel.moving_i <= s2_moving_i;
      s3_channel.moving_q <= s2_moving_q;
      s3_partial          <= s2_offset.partial;
      s3_total            <= s2_offset.total;
      s3_oldest           <= s2_oldest;
      s3_reduced_i        <= s2_moving_i[MOVING_W-1:4];
      s3_reduced_q        <= s2_moving_q[MOVING_W-1:4];
    end
    if (s2_valid && s2_tag.weight.lane1_used) begin
      s3_lane1_channel.moving_i <= s2_lane1_moving_i;
      s3_lane1_channel.moving_q <= s2_lane1_moving_q;
      s3_lane1_offset.history_i <= s2_lane1.sample_i;
      s3_lane1_offset.history_q <= s2_lane1.sample_q;
      s3_lane1_reduced_i        <= s2_lane1_moving_i[MOVING_W-1:4];
      s3_lane1_reduced_q        <= s2_lane1_moving_q[MOVING_W-1:4];
    end
  end

  // Stages 4 and 5: square the reduced sums
  wr_mult #(
      .A_W(TAP_W),
      .B_W(TAP_W)
  ) u_square_i (
      .clk    (clk),
      .a      (s3_reduced_i),
      .b      (s3_reduced_i),
      .product(square_i)
  );

  wr_mult #(
      .A_W(TAP_W),
      .B_W(TAP_W)
  ) u_square_q (
      .clk    (clk),
      .a      (s3_reduced_q),
      .b      (s3_reduced_q),
      .product(square_q)
  );

  wr_mult #(
      .A_W(TAP_W),
      .B_W(TAP_W)
  ) u_lane1_square_i (
      .clk    (clk),
      .a      (s3_lane1_reduced_i),
      .b      (s3_lane1_reduced_i),
      .product(lane1_square_i)
  );

  wr_mult #(
      .A_W(TAP_W),
      .B_W(TAP_W)
  ) u_lane1_square_q (
      .clk    (clk),
      .a      (s3_lane1_reduced_q),
      .b      (s3_lane1_reduced_q),
      .product(lane1_square_q)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_tag     <= s3_tag;
      s4_place   <= s3_place;
      s4_channel <= s3_channel;
      s4_partial <= s3_partial;
      s4_total   <= s3_total;
      s4_oldest  <= s3_oldest;
    end
    if (s4_valid) begin
      s5_tag          <= s4_tag;
      s5_place        <= s4_place;
      s5_channel      <= s4_channel;
      s5_partial_read <= s4_partial;
      s5_total_read   <= s4_total;
      s5_oldest       <= s4_oldest;
    end
  end

  // Stage 6: add the energy to its offset, slide the block sum, keep the running best
  assign power = {1'b0, square_i} + {1'b0, square_q};
  assign lane1_power = {1'b0, lane1_square_i} + {1'b0, lane1_square_q};
  assign lane0_energy = LANE_ENERGY_W'(power >> ENERGY_SHIFT);
  assign lane1_energy = LANE_ENERGY_W'(lane1_power >> ENERGY_SHIFT);

  // Scale each lane by its floor relative to the lower one
  assign lane0_weighted = s5_tag.weight.take[0] ? lane0_energy >> s5_tag.weight.shift[0] : '0;
  assign lane1_weighted = s5_tag.weight.take[1] ? lane1_energy >> s5_tag.weight.shift[1] : '0;
  assign energy = ENERGY_W'(lane0_weighted) + ENERGY_W'(lane1_weighted);
  assign s5_testable = s5_place.completes && (s5_tag.count[OFFSET_W-1:0] == '1) &&
      (s5_place.block >= BLOCK_W'(MIN_BLOCKS - 1));

  always_comb begin
    s5_partial     = s5_partial_read;
    s5_total       = s5_total_read;
    s5_best        = s5_channel.best;
    s5_best_offset = s5_channel.best_offset;
    s5_energy_sum  = s5_channel.energy_sum;
    if (s5_place.settled) begin
      s5_partial = (s5_place.position < POSITION_W'(TAP_SAMPLES_PER_SYMBOL)) ?
          PARTIAL_W'(energy) : s5_partial_read + PARTIAL_W'(energy);
    end
    if (s5_place.completes) begin
      s5_total = ((s5_place.block == '0) ? '0 : s5_total_read) + TOTAL_W'(s5_partial) -
          TOTAL_W'(s5_oldest);
      if (s5_tag.count[OFFSET_W-1:0] == '0) begin
        s5_best        = s5_total;
        s5_best_offset = '0;
        s5_energy_sum  = SUM_W'(s5_total);
      end else begin
        if (s5_total > s5_channel.best) begin
          s5_best        = s5_total;
          s5_best_offset = s5_tag.count[OFFSET_W-1:0];
        end
        s5_energy_sum = s5_channel.energy_sum + SUM_W'(s5_total);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s6_valid <= 1'b0;
    end else begin
      s6_valid <= s5_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s5_valid) begin
      s6_channel_id          <= s5_tag.channel;
      s6_epoch               <= s5_tag.epoch;
      s6_frame               <= s5_tag.frame;
      s6_count               <= s5_tag.count + 1'b1;
      s6_offset_index        <= s5_tag.count[OFFSET_W-1:0];
      s6_channel             <= s5_channel;
      s6_channel.best        <= s5_best;
      s6_channel.best_offset <= s5_best_offset;
      s6_channel.energy_sum  <= s5_energy_sum;
      s6_offset.history_i    <= s5_tag.sample_i;
      s6_offset.history_q    <= s5_tag.sample_q;
      s6_offset.partial      <= s5_partial;
      s6_offset.total        <= s5_total;
      s6_completes           <= s5_place.completes;
      s6_testable            <= s5_testable;
      s6_slot                <= s5_place.block[SLOT_W-1:0];
    end
  end

  // Stage 7: test, report and write back
  assign test_best = TEST_W'(s6_channel.best) << CONTRAST_SHIFT;
  assign test_base = TEST_W'(s6_channel.energy_sum);

  // Multiply the sum by 21 with shifts
  assign test_sum = (test_base << 4) + (test_base << 2) + test_base;

  assign timing_pass = s6_valid && s6_testable && (test_best > test_sum);
  assign no_timing = s6_valid && !timing_pass && (s6_count == COUNT_W'(NO_TIMING_SAMPLES));
  assign search_done = timing_pass || no_timing;

  assign offset_write_addr = {s6_channel_id, s6_offset_index};
  assign ring_write_addr = {s6_channel_id, s6_offset_index, s6_slot};

  assign event_push = search_done;
  assign event_entry = '{
          timing_pass: timing_pass,
          channel: s6_channel_id,
          epoch: s6_epoch,
          frame: s6_frame,
          offset: s6_channel.best_offset
      };

  // Queue events until wr_ctx takes them. A channel has at most one waiting, so none is lost.
  wr_fifo #(
      .WIDTH($bits(event_entry_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_event_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (event_push),
      .in_ready (event_ready),
      .in_data  (event_entry),
      .out_valid(events.valid),
      .out_ready(events.ready),
      .out_data (event_head),
      .count    (event_count)
  );

  // Expand the queued entry into an event
  always_comb begin
    events.event_word         = '0;
    events.event_word.code    = event_head.timing_pass ? EV_TIMING_DONE : EV_NO_TIMING;
    events.event_word.channel = event_head.channel;
    events.event_word.epoch   = event_head.epoch;
    events.event_word.frame   = event_head.frame;
    events.event_word.aux     = event_head.timing_pass ? 32'(event_head.offset) : '0;
  end

endmodule

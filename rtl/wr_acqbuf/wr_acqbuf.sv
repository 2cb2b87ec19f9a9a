// Search quantizer and window ring

module wr_acqbuf
  import wr_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          wr_tap_if.sink      taps,
          wr_window_if.acqbuf windows
);

  // Quantizer: q stands for q x 2^(scale + SHIFT_BASE) tap LSBs
  localparam int unsigned SCALE_W = 3;
  localparam int unsigned SHIFT_BASE = 3;
  localparam logic [SCALE_W-1:0] SCALE_RESET = 3'd2;
  localparam logic [SCALE_W-1:0] SCALE_MAX = 3'd7;
  localparam int signed QUANT_LIMIT = 7;

  // Level control per hop: step up above a mean |I| + |Q| of 5, down below 2
  localparam int unsigned LEVEL_W = 14;

  // Samples dropped after a restart while the halfband cascade fills
  localparam int unsigned SETTLE_W = 5;
  localparam logic [SETTLE_W-1:0] SETTLE_SAMPLES = 5'd24;

  // Ring storage: 32 rings of 768 words a lane, each lane in one single-port array
  localparam int unsigned HOP_W = FFT_MAX_LOG2 - 1;
  localparam int unsigned RING_DEPTH = NUM_CHANNELS * RING_WORDS;
  localparam int unsigned RING_PHYS_W = $clog2(RING_DEPTH);
  localparam int unsigned LANE_W = 2;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned REQUEST_DEPTH = 4;
  localparam logic [RING_ADDR_W-1:0] LAST_WORD = RING_ADDR_W'(RING_WORDS - 1);

  typedef struct packed {
    logic [SCALE_W-1:0]     scale;
    logic [SCALE_W-1:0]     scale_previous;
    logic                   scale_b;
    logic [SETTLE_W-1:0]    settle;
    logic [RING_ADDR_W-1:0] word;
    logic [LANE_W-1:0]      lane;
    logic [HOP_W-1:0]       hop_count;
    logic                   hop_full;
    logic [LEVEL_W-1:0]     level;
    logic [SCALE_W-1:0]     lane1_scale;
    logic [SCALE_W-1:0]     lane1_scale_previous;
    logic [LEVEL_W-1:0]     lane1_level;
    logic                   lane1_absent;
    logic                   lane1_absent_previous;
  } context_t;

  typedef struct packed {
    logic [RING_ADDR_W-1:0] word;
    logic [LANE_W-1:0]      lane;
    logic [BYTE_W-1:0]      data;
    logic                   lane1;
    logic [BYTE_W-1:0]      lane1_data;
  } pending_write_t;

  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  sample;
    logic                  combined;
    logic                  lane0_b;
    logic                  lane1_valid;
    logic [CHANNEL_W-1:0]  channel;
    logic [EPOCH_W-1:0]    epoch;
    logic [FFT_LOG2_W-1:0] log2_points;
    logic [FRAME_W-1:0]    frame;
    logic [STAMP_W-1:0]    stamp;
    logic [9:0]            search_range;
    logic [15:0]           threshold;
    logic                  aid_active;
    logic [NCO_W-1:0]      aid_frequency;
    logic [AID_RANGE_W-1:0] aid_range;
    logic [15:0]           aid_threshold;
  } slot_t;

  // Capture the slot
  slot_t                   capture;
  logic signed [TAP_W-1:0] capture_i;
  logic signed [TAP_W-1:0] capture_q;
  logic signed [TAP_W-1:0] capture_lane1_i;
  logic signed [TAP_W-1:0] capture_lane1_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture   <= '0;
      capture_i <= '0;
      capture_q <= '0;
    end else begin
      capture.valid        <= taps.valid && (taps.token.state == ST_SEARCH);
      capture.first        <= taps.token.first;
      capture.sample       <= taps.search_valid;
      capture.combined     <= (taps.token.cfg.antenna == ANTENNA_COMBINED);
      capture.lane0_b      <= (taps.token.cfg.antenna == ANTENNA_B);
      capture.lane1_valid  <= taps.lane1_valid;
      capture.channel      <= taps.token.channel;
      capture.epoch        <= taps.token.epoch;
      capture.log2_points  <= window_log2(taps.token.cfg.rate);
      capture.frame        <= taps.token.frame;
      capture.stamp        <= taps.stamp;
      capture.search_range <= taps.token.cfg.search_range;
      capture.threshold    <= taps.token.cfg.threshold;
      capture.aid_active    <= taps.token.aid_active;
      capture.aid_frequency <= taps.token.cfg.aid_frequency;
      capture.aid_range     <= taps.token.cfg.aid_range;
      capture.aid_threshold <= taps.token.cfg.aid_threshold;
      capture_i            <= taps.search_i;
      capture_q            <= taps.search_q;
    end
  end

  always_ff @(posedge clk) begin
    if (taps.valid && taps.token.cfg.antenna == ANTENNA_COMBINED) begin
      capture_lane1_i <= taps.lane1_search_i;
      capture_lane1_q <= taps.lane1_search_q;
    end
  end

  // Keep one context per channel
  context_t                  contexts      [NUM_CHANNELS];
  context_t                  context_next;
  logic                      context_write;

  // Quantize against the channel's current scale
  context_t                  quant_context;
  logic signed [QUANT_W-1:0] quant_i;
  logic signed [QUANT_W-1:0] quant_q;
  logic signed [QUANT_W-1:0] quant_lane1_i;
  logic signed [QUANT_W-1:0] quant_lane1_q;
  slot_t                     quant_slot;

  function automatic logic signed [QUANT_W-1:0] quantize(input logic signed [TAP_W-1:0] value,
                                                         input logic [SCALE_W-1:0] scale);
    logic [3:0] shift;
    logic signed [TAP_W:0] rounded;
    logic signed [TAP_W:0] shifted;
    shift   = 4'(SHIFT_BASE) + 4'(scale);
    rounded = 17'(value) + (17'sd1 <<< (shift - 4'd1));
    shifted = rounded >>> shift;
    if (shifted > 17'(QUANT_LIMIT)) begin
      quantize = QUANT_W'(QUANT_LIMIT);
    end else if (shifted < -17'(QUANT_LIMIT)) begin
      quantize = QUANT_W'(-QUANT_LIMIT);
    end else begin
      quantize = shifted[QUANT_W-1:0];
    end
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quant_slot    <= '0;
      quant_context <= '0;
      quant_i       <= '0;
      quant_q       <= '0;
    end else begin
      quant_slot    <= capture;
      quant_context <= contexts[capture.channel];
      quant_i       <= quantize(capture_i, contexts[capture.channel].scale);
      quant_q       <= quantize(capture_q, contexts[capture.channel].scale);
    end
  end

  always_ff @(posedge clk) begin
    if (capture.valid && capture.combined) begin
      quant_lane1_i <= quantize(capture_lane1_i, contexts[capture.channel].lane1_scale);
      quant_lane1_q <= quantize(capture_lane1_q, contexts[capture.channel].lane1_scale);
    end
  end

  // Count samples, hops and the level
  logic           [    HOP_W:0] hop_length;
  logic           [  HOP_W-1:0] hop_last;
  logic           [LEVEL_W-1:0] level_sum;
  logic           [LEVEL_W-1:0] level_high;
  logic           [LEVEL_W-1:0] level_low;
  logic           [QUANT_W-1:0] magnitude_i;
  logic           [QUANT_W-1:0] magnitude_q;
  logic           [LEVEL_W-1:0] lane1_level_sum;
  logic           [QUANT_W-1:0] lane1_magnitude_i;
  logic           [QUANT_W-1:0] lane1_magnitude_q;
  logic                         lane1_accept;
  logic                         lane1_absent;
  logic                         accept_sample;
  logic                         hop_end;
  logic                         post_window;
  logic           [SCALE_W-1:0] scale_next;
  logic           [SCALE_W-1:0] lane1_scale_next;
  pending_write_t               new_write;
  window_req_t                  new_request;

  assign hop_length = (HOP_W + 1)'(1) << (quant_slot.log2_points - 4'd1);
  assign hop_last = HOP_W'(hop_length - 1'b1);
  assign magnitude_i = quant_i[QUANT_W-1] ? QUANT_W'(-quant_i) : QUANT_W'(quant_i);
  assign magnitude_q = quant_q[QUANT_W-1] ? QUANT_W'(-quant_q) : QUANT_W'(quant_q);
  assign level_sum = quant_context.level + LEVEL_W'(magnitude_i) + LEVEL_W'(magnitude_q);
  assign lane1_magnitude_i = quant_lane1_i[QUANT_W-1] ? QUANT_W'(-quant_lane1_i)
                                                      : QUANT_W'(quant_lane1_i);
  assign lane1_magnitude_q = quant_lane1_q[QUANT_W-1] ? QUANT_W'(-quant_lane1_q)
                                                      : QUANT_W'(quant_lane1_q);
  assign lane1_level_sum = quant_context.lane1_level + LEVEL_W'(lane1_magnitude_i)
      + LEVEL_W'(lane1_magnitude_q);
  assign level_high = (LEVEL_W'(hop_length) << 2) + LEVEL_W'(hop_length);
  assign level_low = LEVEL_W'(hop_length) << 1;
  assign accept_sample = quant_slot.valid && !quant_slot.first && quant_slot.sample &&
                         (quant_context.settle == '0);
  assign hop_end = accept_sample && (quant_context.hop_count == hop_last);
  assign post_window = hop_end && quant_context.hop_full;
  assign lane1_accept = accept_sample && quant_slot.combined;

  // Note a slot without B among the slots of this hop, with or without a sample
  assign lane1_absent = quant_context.lane1_absent || !quant_slot.lane1_valid;

  // Step the scale by one at most, and only at a hop end
  always_comb begin
    scale_next = quant_context.scale;
    if (level_sum > level_high && quant_context.scale != SCALE_MAX) begin
      scale_next = quant_context.scale + 1'b1;
    end else if (level_sum < level_low && quant_context.scale != '0) begin
      scale_next = quant_context.scale - 1'b1;
    end
  end

  always_comb begin
    lane1_scale_next = quant_context.lane1_scale;
    if (lane1_level_sum > level_high && quant_context.lane1_scale != SCALE_MAX) begin
      lane1_scale_next = quant_context.lane1_scale + 1'b1;
    end else if (lane1_level_sum < level_low && quant_context.lane1_scale != '0) begin
      lane1_scale_next = quant_context.lane1_scale - 1'b1;
    end
  end

  always_comb begin
    context_next  = quant_context;
    context_write = 1'b0;
    if (quant_slot.valid && quant_slot.first) begin
      context_write               = 1'b1;
      context_next.scale_previous = quant_context.scale;
      context_next.settle         = quant_slot.sample ? SETTLE_SAMPLES - 1'b1 : SETTLE_SAMPLES;
      context_next.word           = '0;
      context_next.lane           = '0;
      context_next.hop_count      = '0;
      context_next.hop_full       = 1'b0;
      context_next.level          = '0;
    end else if (quant_slot.valid && quant_slot.sample && quant_context.settle != '0) begin
      context_write       = 1'b1;
      context_next.settle = quant_context.settle - 1'b1;
    end else if (quant_slot.valid && quant_slot.combined && !quant_slot.sample &&
                 quant_context.settle == '0) begin
      context_write             = 1'b1;
      context_next.lane1_absent = lane1_absent;
    end else if (accept_sample) begin
      context_write     = 1'b1;
      context_next.lane = quant_context.lane + 1'b1;
      if (quant_context.lane == '1) begin
        context_next.word = (quant_context.word == LAST_WORD) ? '0 : quant_context.word + 1'b1;
      end
      if (hop_end) begin
        context_next.hop_count      = '0;
        context_next.hop_full       = 1'b1;
        context_next.level          = '0;
        context_next.scale_previous = quant_context.scale;
        context_next.scale          = scale_next;
      end else begin
        context_next.hop_count = quant_context.hop_count + 1'b1;
        context_next.level     = level_sum;
      end
      if (lane1_accept && hop_end) begin
        context_next.lane1_level           = '0;
        context_next.lane1_scale_previous  = quant_context.lane1_scale;
        context_next.lane1_scale           = lane1_scale_next;
        context_next.lane1_absent          = 1'b0;
        context_next.lane1_absent_previous = lane1_absent;
      end else if (lane1_accept) begin
        context_next.lane1_level  = lane1_level_sum;
        context_next.lane1_absent = lane1_absent;
      end
    end

    // Restart lane 0's scale when the restart moves it to the other antenna
    if (quant_slot.valid && quant_slot.first && (quant_slot.lane0_b != quant_context.scale_b)) begin
      context_next.scale          = SCALE_RESET;
      context_next.scale_previous = SCALE_RESET;
      context_next.scale_b        = quant_slot.lane0_b;
    end

    // Restart lane 1's scale too, which may be left from a time the lane was unused
    if (quant_slot.valid && quant_slot.first) begin
      context_next.lane1_scale           = SCALE_RESET;
      context_next.lane1_scale_previous  = SCALE_RESET;
      context_next.lane1_level           = '0;
      context_next.lane1_absent          = 1'b0;
      context_next.lane1_absent_previous = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        contexts[channel]                      <= '0;
        contexts[channel].scale                <= SCALE_RESET;
        contexts[channel].scale_previous       <= SCALE_RESET;
        contexts[channel].settle               <= SETTLE_SAMPLES;
        contexts[channel].lane1_scale          <= SCALE_RESET;
        contexts[channel].lane1_scale_previous <= SCALE_RESET;
      end
    end else if (context_write) begin
      contexts[quant_slot.channel] <= context_next;
    end
  end

  assign new_write.word = quant_context.word;
  assign new_write.lane = quant_context.lane;
  assign new_write.data = {quant_q, quant_i};
  assign new_write.lane1 = quant_slot.combined;
  assign new_write.lane1_data = {quant_lane1_q, quant_lane1_i};

  always_comb begin
    new_request              = '0;
    new_request.channel      = quant_slot.channel;
    new_request.epoch        = quant_slot.epoch;
    new_request.log2_points  = quant_slot.log2_points;
    new_request.end_word     = quant_context.word;
    new_request.scale_first  = quant_context.scale_previous;
    new_request.scale_second = quant_context.scale;
    new_request.end_frame    = quant_slot.frame;
    new_request.end_stamp    = quant_slot.stamp;
    new_request.search_range = quant_slot.search_range;
    new_request.threshold    = quant_slot.threshold;
    new_request.aid_active    = quant_slot.aid_active;
    new_request.aid_frequency = quant_slot.aid_frequency;
    new_request.aid_range     = quant_slot.aid_range;
    new_request.aid_threshold = quant_slot.aid_threshold;
    if (quant_slot.combined) begin
      new_request.combined           = 1'b1;
      new_request.lane1_present      = !(lane1_absent || quant_context.lane1_absent_previous);
      new_request.lane1_scale_first  = quant_context.lane1_scale_previous;
      new_request.lane1_scale_second = quant_context.lane1_scale;
    end
  end

  // Drop the channel's waiting request on a restart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      windows.clear_valid   <= 1'b0;
      windows.clear_channel <= '0;
    end else begin
      windows.clear_valid   <= quant_slot.valid && quant_slot.first;
      windows.clear_channel <= quant_slot.channel;
    end
  end

  // Queue window requests
  // The FIFO flags are read only by the bound checker, which flags a request lost to a full FIFO.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 request_ready;
  logic [$clog2(REQUEST_DEPTH + 1)-1:0] request_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wr_fifo #(
      .WIDTH($bits(window_req_t)),
      .DEPTH(REQUEST_DEPTH)
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (post_window),
      .in_ready (request_ready),
      .in_data  (new_request),
      .out_valid(windows.req_valid),
      .out_ready(windows.req_ready),
      .out_data (windows.req),
      .count    (request_count)
  );

  // Pending writes, one per channel, retired while no read holds the ring
  pending_write_t                    pending        [NUM_CHANNELS];
  logic           [NUM_CHANNELS-1:0] pending_valid;
  logic                              retire;
  logic           [   CHANNEL_W-1:0] retire_channel;

  always_comb begin
    retire         = 1'b0;
    retire_channel = '0;
    for (int channel = NUM_CHANNELS - 1; channel >= 0; channel--) begin
      if (pending_valid[channel]) begin
        retire         = !windows.rd_en;
        retire_channel = CHANNEL_W'(channel);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        pending[channel] <= '0;
      end
    end else begin
      if (retire) begin
        pending_valid[retire_channel] <= 1'b0;
      end
      if (accept_sample) begin
        pending_valid[quant_slot.channel] <= 1'b1;
        pending[quant_slot.channel]       <= new_write;
      end
    end
  end

  // Address a ring word: channel x 768 + word
  function automatic logic [RING_PHYS_W-1:0] ring_address(input logic [CHANNEL_W-1:0] channel,
                                                          input logic [RING_ADDR_W-1:0] word);
    ring_address = (RING_PHYS_W'(channel) << 9) + (RING_PHYS_W'(channel) << 8) + RING_PHYS_W'(word);
  endfunction

  logic           [RING_PHYS_W-1:0] read_address;
  logic           [RING_PHYS_W-1:0] write_address;
  pending_write_t                   write_entry;
  logic           [           31:0] write_data;
  logic           [           31:0] write_mask;

  assign read_address  = ring_address(windows.rd_channel, windows.rd_word);
  assign write_entry   = pending[retire_channel];
  assign write_address = ring_address(retire_channel, write_entry.word);
  assign write_data    = {4{write_entry.data}};
  assign write_mask    = 32'hFF << (write_entry.lane * BYTE_W);

  logic [31:0] ring_rdata;
  logic [31:0] lane1_ring_rdata;

  wr_ram_1p #(
      .WIDTH(32),
      .DEPTH(RING_DEPTH)
  ) u_ring (
      .clk  (clk),
      .en   (windows.rd_en || retire),
      .we   (!windows.rd_en),
      .addr (windows.rd_en ? read_address : write_address),
      .wdata(write_data),
      .wmask(write_mask),
      .rdata(ring_rdata)
  );

  // Write lane 1's byte only for a combined channel
  wr_ram_1p #(
      .WIDTH(32),
      .DEPTH(RING_DEPTH)
  ) u_lane1_ring (
      .clk  (clk),
      .en   (windows.rd_en || (retire && write_entry.lane1)),
      .we   (!windows.rd_en),
      .addr (windows.rd_en ? read_address : write_address),
      .wdata({4{write_entry.lane1_data}}),
      .wmask(write_mask),
      .rdata(lane1_ring_rdata)
  );

  // Merge a write still waiting for the ring into the read data
  pending_write_t              read_pending;
  logic                        read_hit;
  logic                        read_issued;
  logic                        read_hit_held;
  logic           [LANE_W-1:0] read_lane_held;
  logic           [BYTE_W-1:0] read_byte_held;
  logic           [      31:0] read_merged;
  logic                        lane1_read_hit_held;
  logic           [BYTE_W-1:0] lane1_read_byte_held;
  logic           [      31:0] lane1_read_merged;

  assign read_pending = pending[windows.rd_channel];
  assign read_hit     = pending_valid[windows.rd_channel] && (read_pending.word == windows.rd_word);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_issued    <= 1'b0;
      read_hit_held  <= 1'b0;
      read_lane_held <= '0;
      read_byte_held <= '0;
      lane1_read_hit_held  <= 1'b0;
      lane1_read_byte_held <= '0;
    end else begin
      read_issued    <= windows.rd_en;
      read_hit_held  <= windows.rd_en && read_hit;
      read_lane_held <= read_pending.lane;
      read_byte_held <= read_pending.data;
      lane1_read_hit_held  <= windows.rd_en && read_hit && read_pending.lane1;
      lane1_read_byte_held <= read_pending.lane1_data;
    end
  end

  always_comb begin
    read_merged = ring_rdata;
    if (read_hit_held) begin
      read_merged[read_lane_held*BYTE_W+:BYTE_W] = read_byte_held;
    end
    lane1_read_merged = lane1_ring_rdata;
    if (lane1_read_hit_held) begin
      lane1_read_merged[read_lane_held*BYTE_W+:BYTE_W] = lane1_read_byte_held;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      windows.rd_valid <= 1'b0;
      windows.rd_data <= '0;
      windows.rd_data_lane1 <= '0;
    end else begin
      windows.rd_valid <= read_issued;
      windows.rd_data <= read_merged;
      windows.rd_data_lane1 <= lane1_read_merged;
    end
  end

endmodule

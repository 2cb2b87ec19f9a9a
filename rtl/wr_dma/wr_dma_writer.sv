// Ring state and AXI writes

module wr_dma_writer
  import wr_pkg::*;
#(
    parameter int unsigned RINGS = NUM_RINGS,
    parameter int unsigned STAGE_DEPTH = 8,
    parameter int unsigned ENTRY_BEATS = 32,
    parameter int unsigned STAGE_ADDR_W = 10,
    parameter int unsigned RING_BITS = (RINGS > 1) ? $clog2(RINGS) : 1,
    parameter int unsigned STAGE_W = $clog2(STAGE_DEPTH),
    parameter int unsigned BEAT_W = $clog2(ENTRY_BEATS)
) (
    input  logic                             clk,
    input  logic                             rst_n,
           wr_ring_if.dma                    rings,
    input  logic          [       RINGS-1:0] stage_empty,
    input  logic          [     STAGE_W-1:0] stage_head        [RINGS],
    input  logic          [      BEAT_W-1:0] head_payload_beats[RINGS],
    output logic          [       RINGS-1:0] stage_pop,
    input  logic          [       RINGS-1:0] intake_drop,
    output logic          [       RINGS-1:0] ring_accepting,
    output logic                             stage_read,
    output logic          [STAGE_ADDR_W-1:0] stage_read_addr,
    input  logic          [  AXI_DATA_W-1:0] stage_read_data,
    output logic          [    AXI_ID_W-1:0] m_axi_awid,
    output logic          [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic          [             7:0] m_axi_awlen,
    output logic          [             2:0] m_axi_awsize,
    output logic          [             1:0] m_axi_awburst,
    output logic                             m_axi_awlock,
    output logic          [             3:0] m_axi_awcache,
    output logic          [             2:0] m_axi_awprot,
    output logic          [             3:0] m_axi_awqos,
    output logic          [             3:0] m_axi_awregion,
    output logic                             m_axi_awvalid,
    input  logic                             m_axi_awready,
    output logic          [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic          [             7:0] m_axi_wstrb,
    output logic                             m_axi_wlast,
    output logic                             m_axi_wvalid,
    input  logic                             m_axi_wready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Single-ID manager, so the response ID carries nothing
    input  logic          [    AXI_ID_W-1:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [             1:0] m_axi_bresp,
    input  logic                             m_axi_bvalid,
    output logic                             m_axi_bready
);

  localparam int unsigned MAX_OUTSTANDING = 4;
  localparam int unsigned OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned HEADER_BEATS = RECORD_HEADER_BYTES / 8;
  localparam int unsigned W_FIFO_DEPTH = 4;
  localparam int unsigned INDEX_W = RING_INDEX_W;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_8_BYTES = 3'd3;

  // Ring state
  logic [RINGS-1:0] applied;
  logic [RINGS-1:0] halted;
  logic [RINGS-1:0] switch_pending;
  logic [RINGS-1:0] restart_pending;
  logic [RINGS-1:0] consumer_settling;
  logic [AXI_ADDR_W-1:0] ring_base[RINGS];
  logic [3:0] ring_size[RINGS];
  logic [INDEX_W-1:0] producer[RINGS];
  logic [INDEX_W-1:0] claim[RINGS];
  logic [INDEX_W-1:0] last_producer[RINGS];
  logic [31:0] drops[RINGS];
  logic [1:0] error_response[RINGS];
  logic [AXI_ADDR_W-1:0] error_address[RINGS];
  logic [OUTSTANDING_W-1:0] inflight[RINGS];
  logic [15:0] coalesce_pending[RINGS];
  logic [31:0] coalesce_timer[RINGS];
  logic [RINGS-1:0] irq_pulse;
  logic [RINGS-1:0] switched_pulse;
  logic [RINGS-1:0] has_space;
  logic [RINGS-1:0] serve_ready;
  logic [RINGS-1:0] flush_ready;

  assign ring_accepting = applied & ~halted;

  // Decide which rings can be served
  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      logic [INDEX_W:0] used;
      logic [INDEX_W:0] slots;
      used = {1'b0, claim[ring] - (consumer_settling[ring] ? '0 : rings.cfg[ring].consumer)};
      slots = (INDEX_W + 1)'(1) << ring_size[ring];
      has_space[ring] = (used < slots);
      serve_ready[ring] = applied[ring] && !halted[ring] && !switch_pending[ring] &&
          !restart_pending[ring] && !consumer_settling[ring] && !stage_empty[ring] &&
          has_space[ring];
      flush_ready[ring] = halted[ring] && !stage_empty[ring];
    end
  end

  // Sequence one record at a time
  typedef enum logic [2:0] {
    WRITER_SELECT,
    WRITER_PAYLOAD_ADDRESS,
    WRITER_PAYLOAD_DATA,
    WRITER_HEADER_ADDRESS,
    WRITER_HEADER_DATA
  } writer_state_e;

  writer_state_e writer_state;
  logic [RING_BITS-1:0] current_ring;
  logic [RING_BITS-1:0] round_robin;
  logic [AXI_ADDR_W-1:0] slot_address;
  logic [BEAT_W-1:0] burst_beats;
  logic [BEAT_W-1:0] beats_issued;
  logic [BEAT_W-1:0] first_beat;
  logic select_valid;
  logic [RING_BITS-1:0] select_ring;
  logic flush_valid;
  logic [RING_BITS-1:0] flush_ring;
  logic address_load;
  logic data_issue_done;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic tracker_push;
  logic tracker_pop;

  // Pick the next ring round-robin, and any halted ring to flush
  always_comb begin
    select_valid = 1'b0;
    select_ring  = '0;
    flush_valid  = 1'b0;
    flush_ring   = '0;
    for (int offset = RINGS - 1; offset >= 0; offset--) begin
      logic [RING_BITS-1:0] candidate;
      candidate = round_robin + RING_BITS'(offset);
      if (serve_ready[candidate]) begin
        select_valid = 1'b1;
        select_ring  = candidate;
      end
    end
    for (int ring = RINGS - 1; ring >= 0; ring--) begin
      if (flush_ready[ring]) begin
        flush_valid = 1'b1;
        flush_ring  = RING_BITS'(ring);
      end
    end
  end

  logic [AXI_ADDR_W-1:0] select_slot_address;
  logic [INDEX_W-1:0] select_slot_mask;

  assign select_slot_mask = INDEX_W'((32'd1 << ring_size[select_ring]) - 1);
  assign select_slot_address = ring_base[select_ring] +
      {{(AXI_ADDR_W - INDEX_W - 8) {1'b0}}, claim[select_ring] & select_slot_mask, 8'd0};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writer_state <= WRITER_SELECT;
      current_ring <= '0;
      round_robin  <= '0;
      slot_address <= '0;
      burst_beats  <= '0;
      first_beat   <= '0;
    end else begin
      unique case (writer_state)
        WRITER_SELECT: begin
          if (!flush_valid && select_valid) begin
            current_ring <= select_ring;
            round_robin  <= (select_ring == RING_BITS'(RINGS - 1)) ? '0 : select_ring + 1'b1;
            slot_address <= select_slot_address;
            if (head_payload_beats[select_ring] != '0) begin
              writer_state <= WRITER_PAYLOAD_ADDRESS;
              burst_beats  <= head_payload_beats[select_ring];
              first_beat   <= BEAT_W'(HEADER_BEATS);
            end else begin
              writer_state <= WRITER_HEADER_ADDRESS;
              burst_beats  <= BEAT_W'(HEADER_BEATS);
              first_beat   <= '0;
            end
          end
        end
        WRITER_PAYLOAD_ADDRESS: begin
          if (address_load) begin
            writer_state <= WRITER_PAYLOAD_DATA;
          end
        end
        WRITER_PAYLOAD_DATA: begin
          if (data_issue_done) begin
            writer_state <= WRITER_HEADER_ADDRESS;
            burst_beats  <= BEAT_W'(HEADER_BEATS);
            first_beat   <= '0;
          end
        end
        WRITER_HEADER_ADDRESS: begin
          if (address_load) begin
            writer_state <= WRITER_HEADER_DATA;
          end
        end
        default: begin
          if (data_issue_done) begin
            writer_state <= WRITER_SELECT;
          end
        end
      endcase
    end
  end

  // Pop a written record, or flush one from a halted ring
  always_comb begin
    stage_pop = '0;
    if ((writer_state == WRITER_HEADER_DATA) && data_issue_done) begin
      stage_pop[current_ring] = 1'b1;
    end
    if ((writer_state == WRITER_SELECT) && flush_valid) begin
      stage_pop[flush_ring] = 1'b1;
    end
  end

  // Drive the address channel
  logic aw_pending;
  logic address_state;

  assign address_state = (writer_state == WRITER_PAYLOAD_ADDRESS) ||
      (writer_state == WRITER_HEADER_ADDRESS);
  assign address_load = address_state && (!aw_pending || m_axi_awready) &&
      (outstanding < OUTSTANDING_W'(MAX_OUTSTANDING));
  assign m_axi_awvalid = aw_pending && rst_n;
  assign m_axi_awid = '0;
  assign m_axi_awsize = SIZE_8_BYTES;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = '0;
  assign m_axi_awprot = '0;
  assign m_axi_awqos = '0;
  assign m_axi_awregion = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending   <= 1'b0;
      m_axi_awaddr <= '0;
      m_axi_awlen  <= '0;
    end else if (address_load) begin
      aw_pending <= 1'b1;
      m_axi_awaddr <= slot_address +
          ((writer_state == WRITER_PAYLOAD_ADDRESS) ? AXI_ADDR_W'(PAYLOAD_OFFSET) : '0);
      m_axi_awlen <= 8'(burst_beats - 1'b1);
    end else if (m_axi_awready) begin
      aw_pending <= 1'b0;
    end
  end

  // Read staged beats into the data channel
  logic read_pending;
  logic read_last;
  logic [$clog2(W_FIFO_DEPTH + 1)-1:0] w_count;
  // Reads are issued only with room in the FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  logic w_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic data_state;
  logic beat_last;
  logic w_out_valid;

  assign data_state = (writer_state == WRITER_PAYLOAD_DATA) || (writer_state == WRITER_HEADER_DATA);
  assign beat_last = (beats_issued == burst_beats - 1'b1);
  assign stage_read = data_state && (beats_issued != burst_beats) && ((w_count + ($clog2(
      W_FIFO_DEPTH + 1
  ))'(read_pending)) < ($clog2(
      W_FIFO_DEPTH + 1
  ))'(W_FIFO_DEPTH));
  assign stage_read_addr = {current_ring, stage_head[current_ring], first_beat + beats_issued};
  assign data_issue_done = data_state && stage_read && beat_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_issued <= '0;
      read_pending <= 1'b0;
      read_last <= 1'b0;
    end else begin
      read_pending <= stage_read;
      read_last <= stage_read && beat_last;
      if (address_load) begin
        beats_issued <= '0;
      end else if (stage_read) begin
        beats_issued <= beats_issued + 1'b1;
      end
    end
  end

  wr_fifo #(
      .WIDTH(AXI_DATA_W + 1),
      .DEPTH(W_FIFO_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_ready (w_in_ready),
      .in_data  ({read_last, stage_read_data}),
      .out_valid(w_out_valid),
      .out_ready(m_axi_wready && rst_n),
      .out_data ({m_axi_wlast, m_axi_wdata}),
      .count    (w_count)
  );

  assign m_axi_wvalid = w_out_valid && rst_n;
  assign m_axi_wstrb  = '1;

  // Track bursts until their responses
  typedef struct packed {
    logic [RING_BITS-1:0]  ring;
    logic                  is_header;
    logic [AXI_ADDR_W-1:0] address;
  } tracker_entry_t;

  tracker_entry_t tracker_in;
  tracker_entry_t tracker_out;
  logic tracker_valid;
  // The outstanding limit keeps the tracker from filling
  /* verilator lint_off UNUSEDSIGNAL */
  logic tracker_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tracker_push = address_load;
  assign tracker_in.ring = current_ring;
  assign tracker_in.is_header = (writer_state == WRITER_HEADER_ADDRESS);
  assign tracker_in.address = slot_address +
      ((writer_state == WRITER_PAYLOAD_ADDRESS) ? AXI_ADDR_W'(PAYLOAD_OFFSET) : '0);
  assign m_axi_bready = rst_n;
  assign tracker_pop = m_axi_bvalid && m_axi_bready && tracker_valid;

  wr_fifo #(
      .WIDTH($bits(tracker_entry_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_tracker (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tracker_push),
      .in_ready (tracker_in_ready),
      .in_data  (tracker_in),
      .out_valid(tracker_valid),
      .out_ready(tracker_pop),
      .out_data (tracker_out),
      .count    (outstanding)
  );

  // Update each ring
  logic response_error;

  assign response_error = m_axi_bresp[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ring = 0; ring < RINGS; ring++) begin
        applied[ring] <= 1'b0;
        halted[ring] <= 1'b0;
        switch_pending[ring] <= 1'b0;
        restart_pending[ring] <= 1'b0;
        consumer_settling[ring] <= 1'b0;
        ring_base[ring] <= '0;
        ring_size[ring] <= '0;
        producer[ring] <= '0;
        claim[ring] <= '0;
        last_producer[ring] <= '0;
        drops[ring] <= '0;
        error_response[ring] <= '0;
        error_address[ring] <= '0;
        inflight[ring] <= '0;
        coalesce_pending[ring] <= '0;
        coalesce_timer[ring] <= '0;
        irq_pulse[ring] <= 1'b0;
        switched_pulse[ring] <= 1'b0;
      end
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        logic response_here;
        logic header_done;
        logic header_dropped;
        logic record_written;
        logic [1:0] drop_increment;
        logic busy_here;
        logic coalesce_fire;
        logic [15:0] coalesce_limit;

        response_here = tracker_pop && (tracker_out.ring == RING_BITS'(ring));
        header_done = response_here && tracker_out.is_header;
        header_dropped = header_done && (halted[ring] || response_error);
        record_written = header_done && !header_dropped;
        busy_here = (writer_state != WRITER_SELECT) && (current_ring == RING_BITS'(ring));

        // Count bursts in flight
        inflight[ring] <= inflight[ring] +
            OUTSTANDING_W'(tracker_push && (current_ring == RING_BITS'(ring))) -
            OUTSTANDING_W'(response_here);

        // Halt on an error response
        if (response_here && response_error && !halted[ring]) begin
          halted[ring] <= 1'b1;
          error_response[ring] <= m_axi_bresp;
          error_address[ring] <= tracker_out.address;
        end

        // Advance the producer index after the header's response
        if (record_written) begin
          producer[ring] <= producer[ring] + 1'b1;
        end
        if ((writer_state == WRITER_HEADER_DATA) && data_issue_done &&
            (current_ring == RING_BITS'(ring))) begin
          claim[ring] <= claim[ring] + 1'b1;
        end

        // Count drops
        drop_increment = 2'(intake_drop[ring]) + 2'(header_dropped) +
            2'((writer_state == WRITER_SELECT) && flush_valid && (flush_ring == RING_BITS'(ring)));
        if ({1'b0, drops[ring]} + 33'(drop_increment) > 33'hFFFF_FFFF) begin
          drops[ring] <= '1;
        end else begin
          drops[ring] <= drops[ring] + 32'(drop_increment);
        end

        // Switch base and size between records
        switched_pulse[ring] <= 1'b0;
        if (rings.apply[ring]) begin
          switch_pending[ring] <= 1'b1;
        end else if (switch_pending[ring] && (inflight[ring] == '0) && !busy_here &&
                     !response_here) begin
          switch_pending[ring] <= 1'b0;
          applied[ring] <= 1'b1;
          ring_base[ring] <= rings.cfg[ring].base;
          ring_size[ring] <= rings.cfg[ring].size_log2[3:0];
          last_producer[ring] <= producer[ring];
          producer[ring] <= '0;
          claim[ring] <= '0;
          consumer_settling[ring] <= 1'b1;
          switched_pulse[ring] <= 1'b1;
        end
        if (consumer_settling[ring] && !switched_pulse[ring] &&
            (rings.cfg[ring].consumer == '0)) begin
          consumer_settling[ring] <= 1'b0;
        end

        // Restart a halted ring once its bursts are answered
        if (rings.restart[ring]) begin
          restart_pending[ring] <= 1'b1;
        end else if (restart_pending[ring] && (inflight[ring] == '0) && !busy_here &&
                     !response_here) begin
          restart_pending[ring] <= 1'b0;
          halted[ring] <= 1'b0;
          claim[ring] <= producer[ring];
        end

        // Coalesce record interrupts
        coalesce_limit = (rings.cfg[ring].coalesce_count == '0) ? 16'd1 :
            rings.cfg[ring].coalesce_count;
        coalesce_fire = 1'b0;
        if (record_written && ((coalesce_pending[ring] + 1'b1) >= coalesce_limit)) begin
          coalesce_fire = 1'b1;
        end else if ((coalesce_pending[ring] != '0) &&
                     (rings.cfg[ring].coalesce_timeout != '0) &&
                     (coalesce_timer[ring] >= rings.cfg[ring].coalesce_timeout)) begin
          coalesce_fire = 1'b1;
        end
        irq_pulse[ring] <= coalesce_fire;
        if (coalesce_fire) begin
          coalesce_pending[ring] <= '0;
          coalesce_timer[ring]   <= '0;
        end else begin
          if (record_written) begin
            coalesce_pending[ring] <= coalesce_pending[ring] + 1'b1;
          end
          if ((coalesce_pending[ring] != '0) || record_written) begin
            coalesce_timer[ring] <= coalesce_timer[ring] + 1'b1;
          end
        end
      end
    end
  end

  // Report ring state
  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      rings.status[ring].producer = producer[ring];
      rings.status[ring].last_producer = last_producer[ring];
      rings.status[ring].drops = drops[ring];
      rings.status[ring].halted = halted[ring];
      rings.status[ring].error_response = error_response[ring];
      rings.status[ring].error_address = error_address[ring];
      rings.status[ring].irq_records = irq_pulse[ring];
      rings.status[ring].applied = applied[ring];
      rings.status[ring].switched = switched_pulse[ring];
    end
  end

endmodule

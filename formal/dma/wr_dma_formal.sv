// Record writer proof harness

module wr_dma_formal
  import wr_pkg::*;
#(
    parameter int unsigned RINGS = 2,
    parameter int unsigned STAGE_DEPTH = 2,
    parameter int unsigned PROOF_PAYLOAD_BEATS = 2
) (
    input logic clk,
    input logic rst_n,

    // Records
    input logic        record_valid,
    input record_req_t record,

    // Payload
    input logic                  claim_valid,
    input logic [  BUF_ID_W-1:0] claim_buffer,
    input logic                  beat_valid,
    input logic [  BUF_ID_W-1:0] beat_buffer,
    input logic [AXI_DATA_W-1:0] beat_data,
    input logic                  beat_last,

    // Ring settings
    input ring_cfg_t [RINGS-1:0] ring_cfg,
    input logic      [RINGS-1:0] ring_apply,
    input logic      [RINGS-1:0] ring_restart,

    // AXI4 subordinate
    input logic                m_axi_awready,
    input logic                m_axi_wready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [         1:0] m_axi_bresp,
    input logic                m_axi_bvalid,

    // Staging RAM read data, free
    input logic [AXI_DATA_W-1:0] ram_read_a,
    input logic [AXI_DATA_W-1:0] ram_read_b
);

  localparam int unsigned BEAT_COUNT_W = $clog2(PROOF_PAYLOAD_BEATS + 1);

  wr_record_if records ();
  wr_payload_if payload ();
  wr_ring_if #(.RINGS(RINGS)) rings ();

  assign records.valid = record_valid;
  assign records.record = record;
  assign payload.claim_valid = claim_valid;
  assign payload.claim_buffer = claim_buffer;
  assign payload.beat_valid = beat_valid;
  assign payload.beat_buffer = beat_buffer;
  assign payload.beat_data = beat_data;
  assign payload.beat_last = beat_last;
  assign rings.cfg = ring_cfg;
  assign rings.apply = ring_apply;
  assign rings.restart = ring_restart;

  // Outputs are observed by the bound properties only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [           7:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic                  m_axi_awlock;
  logic [           3:0] m_axi_awcache;
  logic [           2:0] m_axi_awprot;
  logic [           3:0] m_axi_awqos;
  logic [           3:0] m_axi_awregion;
  logic                  m_axi_awvalid;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [           7:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_wvalid;
  logic                  m_axi_bready;
  /* verilator lint_on UNUSEDSIGNAL */

  wr_dma #(
      .RINGS      (RINGS),
      .STAGE_DEPTH(STAGE_DEPTH)
  ) u_dma (
      .clk           (clk),
      .rst_n         (rst_n),
      .records       (records),
      .payload       (payload),
      .rings         (rings),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awqos   (m_axi_awqos),
      .m_axi_awregion(m_axi_awregion),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready)
  );

  // Start in reset
  // The proof gives this flag alone an initial value, to mark its first cycle.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      as_reset_first : assume (!rst_n);
    end
  end

  // Take ring bases 256-byte aligned, as the register block supplies them
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    always_comb begin
      as_base_aligned : assume (ring_cfg[ring].base[7:0] == 8'd0);
    end
  end

  // Keep payloads short: at most PROOF_PAYLOAD_BEATS beats after each claim
  logic [BEAT_COUNT_W-1:0] beats_sent[PAYLOAD_BUFFERS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int buffer = 0; buffer < PAYLOAD_BUFFERS; buffer++) begin
        beats_sent[buffer] <= '0;
      end
    end else begin
      for (int buffer = 0; buffer < PAYLOAD_BUFFERS; buffer++) begin
        if (claim_valid && (claim_buffer == BUF_ID_W'(buffer))) begin
          beats_sent[buffer] <= '0;
        end else if (beat_valid && (beat_buffer == BUF_ID_W'(buffer))) begin
          beats_sent[buffer] <= beats_sent[buffer] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      as_short_payload :
      assume (!beat_valid || (beats_sent[beat_buffer] < BEAT_COUNT_W'(PROOF_PAYLOAD_BEATS)));
    end
  end

  // Auxiliary invariants
  // They tie the writer, its FIFOs and the staging queues to the records and bursts that the
  // properties track, so that induction starts only from states the design can reach.
  localparam logic [2:0] WRITER_SELECT = 3'd0;
  localparam logic [2:0] WRITER_PAYLOAD_ADDRESS = 3'd1;
  localparam logic [2:0] WRITER_PAYLOAD_DATA = 3'd2;
  localparam logic [2:0] WRITER_HEADER_ADDRESS = 3'd3;
  localparam logic [2:0] WRITER_HEADER_DATA = 3'd4;
  localparam logic [1:0] INTAKE_COPY = 2'd1;
  localparam int unsigned HEADER_BEATS = RECORD_HEADER_BYTES / 8;
  localparam int unsigned BEAT_W = 5;
  localparam int unsigned STAGE_W = $clog2(STAGE_DEPTH);
  localparam int unsigned BURSTS = 4;
  localparam int unsigned BURST_W = 2;
  localparam int unsigned RING_BITS = (RINGS > 1) ? $clog2(RINGS) : 1;

  logic [2:0] writer_state;
  logic [RING_BITS-1:0] current_ring;
  logic payload_state;
  logic header_state;
  logic copying;
  logic [RING_BITS-1:0] intake_ring;
  logic [BURST_W:0] bursts_live;

  assign writer_state = 3'(u_dma.u_writer.writer_state);
  assign current_ring = u_dma.u_writer.current_ring;
  assign payload_state = (writer_state == WRITER_PAYLOAD_ADDRESS) ||
      (writer_state == WRITER_PAYLOAD_DATA);
  assign header_state = (writer_state == WRITER_HEADER_ADDRESS) ||
      (writer_state == WRITER_HEADER_DATA);
  assign copying = (2'(u_dma.intake_state) == INTAKE_COPY);
  assign intake_ring = u_dma.intake_ring;
  assign bursts_live = u_dma.u_dma_props.issued - u_dma.u_dma_props.b_done;

  // The record being copied enters the tracked queue one cycle after the copy starts
  logic [BEAT_W-1:0] copy_beats;

  assign copy_beats = u_dma.u_dma_props.staged_start[intake_ring] ?
      u_dma.u_dma_props.accepted_beats :
      u_dma.u_dma_props.staged_beats[intake_ring][u_dma.intake_slot];

  // Intake, payload buffers and writer
  always_comb begin
    if (rst_n) begin
      ah_intake_state : assert (2'(u_dma.intake_state) <= INTAKE_COPY);
      ah_intake_copy :
      assert (!copying || ((u_dma.intake_beat <= u_dma.intake_last_beat) &&
          (u_dma.intake_slot == u_dma.stage_tail[intake_ring]) &&
          (u_dma.stage_count[intake_ring] < (STAGE_W + 1)'(STAGE_DEPTH)) &&
          (u_dma.intake_last_beat == BEAT_W'(HEADER_BEATS - 1) + copy_beats)));
      ah_accepted_beats : assert (u_dma.u_dma_props.accepted_beats <= BEAT_W'(PROOF_PAYLOAD_BEATS));
      ah_writer_state : assert (writer_state <= WRITER_HEADER_DATA);
      ah_writer_record :
      assert ((writer_state == WRITER_SELECT) || (u_dma.stage_count[current_ring] != '0));
      ah_writer_payload :
      assert (!payload_state || ((u_dma.u_writer.first_beat == BEAT_W'(HEADER_BEATS)) &&
          (u_dma.u_dma_props.head_beats[current_ring] != '0) &&
          (u_dma.u_writer.burst_beats == u_dma.u_dma_props.head_beats[current_ring])));
      ah_writer_header :
      assert (!header_state || ((u_dma.u_writer.first_beat == '0) &&
          (u_dma.u_writer.burst_beats == BEAT_W'(HEADER_BEATS))));
      ah_writer_beats :
      assert (((writer_state != WRITER_PAYLOAD_DATA) && (writer_state != WRITER_HEADER_DATA)) ||
          (u_dma.u_writer.beats_issued < u_dma.u_writer.burst_beats));
      ah_writer_slot : assert (u_dma.u_writer.slot_address[7:0] == 8'd0);
      ah_w_fifo :
      assert ((4'(u_dma.u_writer.u_w_fifo.count) + 4'(u_dma.u_writer.read_pending) <= 4'd4) &&
          (u_dma.u_writer.u_w_fifo.write_ptr ==
          u_dma.u_writer.u_w_fifo.read_ptr + 2'(u_dma.u_writer.u_w_fifo.count)));
    end
  end

  for (genvar buffer = 0; buffer < PAYLOAD_BUFFERS; buffer++) begin : g_buffer
    always_comb begin
      if (rst_n) begin
        ah_buffer_beats :
        assert ((beats_sent[buffer] <= BEAT_COUNT_W'(PROOF_PAYLOAD_BEATS)) &&
            (BEAT_W'(beats_sent[buffer]) == u_dma.u_dma_props.buffer_beats[buffer]) &&
            (u_dma.payload_beats[buffer] == u_dma.u_dma_props.buffer_beats[buffer]));
      end
    end
  end

  // Order of issued bursts
  always_comb begin
    if (rst_n) begin
      unique case (writer_state)
        WRITER_PAYLOAD_DATA: begin
          ah_issue_payload_data :
          assert (u_dma.u_dma_props.last_issue_payload &&
              (u_dma.u_dma_props.last_issue_ring == current_ring));
        end
        WRITER_HEADER_ADDRESS: begin
          ah_issue_header_address :
          assert ((u_dma.u_dma_props.last_issue_payload ==
              (u_dma.u_dma_props.head_beats[current_ring] != '0)) &&
              (!u_dma.u_dma_props.last_issue_payload ||
              (u_dma.u_dma_props.last_issue_ring == current_ring)));
        end
        WRITER_HEADER_DATA: begin
          ah_issue_header_data :
          assert (!u_dma.u_dma_props.last_issue_payload &&
              (u_dma.u_dma_props.last_issue_ring == current_ring));
        end
        default: begin
          ah_issue_idle : assert (!u_dma.u_dma_props.last_issue_payload);
        end
      endcase
      if (u_dma.u_writer.aw_pending && (u_dma.u_dma_props.last_issue_payload ||
                                         (writer_state == WRITER_HEADER_DATA))) begin
        ah_aw_current :
        assert (m_axi_awaddr[AXI_ADDR_W-1:8] == u_dma.u_writer.slot_address[AXI_ADDR_W-1:8]);
      end
      if (u_dma.u_dma_props.last_aw_payload) begin
        if (u_dma.u_writer.aw_pending) begin
          ah_aw_after_payload :
          assert (u_dma.u_dma_props.queue_header[u_dma.u_dma_props.aw_index] &&
              (u_dma.u_dma_props.queue_ring[u_dma.u_dma_props.aw_index] ==
              u_dma.u_dma_props.last_aw_ring) &&
              (m_axi_awaddr[AXI_ADDR_W-1:8] == u_dma.u_dma_props.last_aw_slot));
        end else begin
          ah_writer_after_payload :
          assert (((writer_state == WRITER_PAYLOAD_DATA) ||
              (writer_state == WRITER_HEADER_ADDRESS)) &&
              (current_ring == u_dma.u_dma_props.last_aw_ring) &&
              (u_dma.u_writer.slot_address[AXI_ADDR_W-1:8] == u_dma.u_dma_props.last_aw_slot));
        end
      end
    end
  end

  // Bursts in flight against the tracker
  always_comb begin
    if (rst_n) begin
      ah_tracker :
      assert ((bursts_live <= 3'(BURSTS)) && (u_dma.u_writer.u_tracker.count == bursts_live) &&
          (u_dma.u_writer.u_tracker.read_ptr == u_dma.u_dma_props.b_index) &&
          (u_dma.u_writer.u_tracker.write_ptr == u_dma.u_dma_props.issued[BURST_W-1:0]));
      ah_aw_pending :
      assert ((u_dma.u_dma_props.issued - u_dma.u_dma_props.aw_done ==
          3'(u_dma.u_writer.aw_pending)) &&
          (u_dma.u_dma_props.aw_done - u_dma.u_dma_props.b_done <= bursts_live));
    end
  end

  for (genvar entry = 0; entry < BURSTS; entry++) begin : g_entry
    localparam logic [BURST_W-1:0] NEXT = BURST_W'(entry + 1);

    logic [BURST_W:0] position;

    assign position = (BURST_W + 1)'(BURST_W'(BURST_W'(entry) - u_dma.u_dma_props.b_index));

    always_comb begin
      if (rst_n && (position < bursts_live)) begin
        ah_tracker_entry :
        assert ((u_dma.u_writer.u_tracker.entries[entry][AXI_ADDR_W+1+:RING_BITS] ==
            u_dma.u_dma_props.queue_ring[entry]) &&
            (u_dma.u_writer.u_tracker.entries[entry][AXI_ADDR_W] ==
            u_dma.u_dma_props.queue_header[entry]));
        if (position + 1'b1 < bursts_live) begin
          ah_queue_pair :
          assert (u_dma.u_dma_props.queue_header[entry] ||
              (u_dma.u_dma_props.queue_header[NEXT] &&
              (u_dma.u_dma_props.queue_ring[NEXT] == u_dma.u_dma_props.queue_ring[entry])));
        end else begin
          ah_queue_last :
          assert ((u_dma.u_dma_props.queue_header[entry] ==
              !u_dma.u_dma_props.last_issue_payload) &&
              (u_dma.u_dma_props.queue_ring[entry] == u_dma.u_dma_props.last_issue_ring));
        end
      end
    end
  end

  // Staging queues and bursts per ring
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring_state
    logic [2:0] headers_live;
    logic [2:0] bursts_here;

    always_comb begin
      headers_live = '0;
      bursts_here  = '0;
      for (int entry = 0; entry < BURSTS; entry++) begin
        if (((BURST_W + 1)'(BURST_W'(BURST_W'(entry) - u_dma.u_dma_props.b_index)) < bursts_live) &&
            (u_dma.u_dma_props.queue_ring[entry] == RING_BITS'(ring))) begin
          bursts_here = bursts_here + 1'b1;
          if (u_dma.u_dma_props.queue_header[entry]) begin
            headers_live = headers_live + 1'b1;
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        ah_stage :
        assert ((u_dma.stage_count[ring] <= (STAGE_W + 1)'(STAGE_DEPTH)) &&
            (u_dma.stage_tail[ring] == u_dma.stage_head[ring] + STAGE_W'(u_dma.stage_count[ring])) &&
            (u_dma.u_dma_props.staged_head[ring] == u_dma.stage_head[ring]) &&
            (u_dma.u_dma_props.staged_count[ring] +
            (STAGE_W + 1)'(u_dma.u_dma_props.staged_start[ring]) == u_dma.stage_count[ring] +
            (STAGE_W + 1)'(copying && (intake_ring == RING_BITS'(ring)))));
        ah_ring_base : assert (u_dma.u_writer.ring_base[ring][7:0] == 8'd0);
        ah_header_open :
        assert (u_dma.u_dma_props.header_open[ring] ==
            ((writer_state == WRITER_HEADER_DATA) && (current_ring == RING_BITS'(ring))));
        ah_headers_pending :
        assert ((u_dma.u_dma_props.headers_pending[ring] == 6'(headers_live)) &&
            (u_dma.u_writer.inflight[ring] == bursts_here));
      end
    end

    for (genvar slot = 0; slot < STAGE_DEPTH; slot++) begin : g_slot
      logic [STAGE_W:0] position;

      assign position = (STAGE_W + 1)'(STAGE_W'(STAGE_W'(slot) - u_dma.stage_head[ring]));

      always_comb begin
        if (rst_n) begin
          if (position < u_dma.u_dma_props.staged_count[ring]) begin
            ah_staged_beats :
            assert (u_dma.u_dma_props.staged_beats[ring][slot] <= BEAT_W'(PROOF_PAYLOAD_BEATS));
          end
          if (position < u_dma.stage_count[ring]) begin
            ah_stage_beats :
            assert (u_dma.u_dma_props.staged_beats[ring][slot] ==
                u_dma.stage_payload_beats[ring][slot]);
          end
        end
      end
    end
  end

  // Reachability of the cases the properties speak about
  always_comb begin
    if (rst_n) begin
      c_record_written : cover (u_dma.u_dma_props.producer_step[1] == 4'd1);
      c_payload_header :
      cover (u_dma.u_writer.address_load && header_state &&
          (u_dma.u_dma_props.head_beats[current_ring] == BEAT_W'(PROOF_PAYLOAD_BEATS)));
      c_four_outstanding : cover (bursts_live == 3'(BURSTS));
      c_drop_full : cover (u_dma.request_drop && u_dma.stage_full[u_dma.request_ring]);
      c_error_halt : cover (u_dma.u_writer.halted[0] && (u_dma.u_writer.drops[0] != '0));
      c_flush : cover ((writer_state == WRITER_SELECT) && u_dma.u_writer.flush_valid);
      c_switch_written :
      cover (u_dma.u_writer.switched_pulse[0] && (u_dma.u_writer.last_producer[0] != '0));
      c_discard : cover (u_dma.u_dma_props.accepted_discard);
    end
  end

endmodule

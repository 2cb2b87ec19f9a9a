// Record writer proof properties

module wr_dma_props
  import wr_pkg::*;
#(
    parameter int unsigned RINGS = NUM_RINGS,
    parameter int unsigned STAGE_DEPTH = 8,
    parameter int unsigned BEAT_W = 5,
    parameter int unsigned RING_BITS = (RINGS > 1) ? $clog2(RINGS) : 1,
    parameter int unsigned STAGE_W = $clog2(STAGE_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Records
    input logic                 record_valid,
    input logic                 record_ready,
    // The ring is taken from the top channel bits
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [CHANNEL_W-1:0] record_channel,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 record_has_payload,
    input logic                 record_discard,
    input logic [ BUF_ID_W-1:0] record_buffer,

    // Payload buffers
    input logic [PAYLOAD_BUFFERS-1:0] payload_free,
    input logic                       claim_valid,
    input logic [       BUF_ID_W-1:0] claim_buffer,
    input logic                       beat_valid,
    input logic [       BUF_ID_W-1:0] beat_buffer,

    // Intake and staging
    input logic                 intake_copy,
    input logic [RING_BITS-1:0] intake_ring,
    input logic [    STAGE_W:0] stage_count[RINGS],
    input logic [    RINGS-1:0] stage_pop,

    // Bursts as the writer starts them
    input logic                 burst_issue,
    input logic [RING_BITS-1:0] burst_ring,
    input logic                 burst_header,
    input logic [   BEAT_W-1:0] burst_beats,

    // Ring state
    input ring_status_t [RINGS-1:0] ring_status,

    // AXI4 manager
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [           7:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [           1:0] m_axi_bresp,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready
);

  localparam int unsigned MAX_OUTSTANDING = 4;
  localparam int unsigned HEADER_BEATS = RECORD_HEADER_BYTES / 8;
  localparam int unsigned PAYLOAD_BEATS = MAX_PAYLOAD_BYTES / 8;
  localparam int unsigned QUEUE_W = 2;
  localparam int unsigned QUEUE_DEPTH = 1 << QUEUE_W;
  localparam int unsigned DELTA_W = 4;
  localparam int unsigned BALANCE_W = 6;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;

  // Handshakes
  logic record_accept;
  logic aw_handshake;
  logic b_handshake;
  logic [RING_BITS-1:0] record_ring;

  assign record_accept = record_valid && record_ready;
  assign record_ring   = record_channel[CHANNEL_W-1-:RING_BITS];
  assign aw_handshake  = m_axi_awvalid && m_axi_awready;
  assign b_handshake   = m_axi_bvalid && m_axi_bready;

  // Count payload beats per buffer since its claim
  logic [BEAT_W-1:0] buffer_beats[PAYLOAD_BUFFERS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int buffer = 0; buffer < PAYLOAD_BUFFERS; buffer++) begin
        buffer_beats[buffer] <= '0;
      end
    end else begin
      for (int buffer = 0; buffer < PAYLOAD_BUFFERS; buffer++) begin
        if (claim_valid && (claim_buffer == BUF_ID_W'(buffer))) begin
          buffer_beats[buffer] <= '0;
        end else if (beat_valid && (beat_buffer == BUF_ID_W'(buffer)) &&
                     (buffer_beats[buffer] < BEAT_W'(PAYLOAD_BEATS))) begin
          buffer_beats[buffer] <= buffer_beats[buffer] + 1'b1;
        end
      end
    end
  end

  // Remember the last accepted record for one cycle
  logic accepted_record;
  logic accepted_discard;
  logic [RING_BITS-1:0] accepted_ring;
  logic [BEAT_W-1:0] accepted_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_record <= 1'b0;
      accepted_discard <= 1'b0;
      accepted_ring <= '0;
      accepted_beats <= '0;
    end else begin
      accepted_record <= record_accept && !record_discard;
      accepted_discard <= record_accept && record_discard;
      accepted_ring <= record_ring;
      accepted_beats <= record_has_payload ? buffer_beats[record_buffer] : '0;
    end
  end

  // Track every burst from its start to its response, in issue order
  logic [RING_BITS-1:0] queue_ring[QUEUE_DEPTH];
  logic queue_header[QUEUE_DEPTH];
  logic [BEAT_W-1:0] queue_beats[QUEUE_DEPTH];
  logic [QUEUE_W:0] issued;
  logic [QUEUE_W:0] aw_done;
  logic [QUEUE_W:0] b_done;
  logic [QUEUE_W-1:0] aw_index;
  logic [QUEUE_W-1:0] b_index;
  logic [QUEUE_W:0] outstanding;

  assign aw_index = aw_done[QUEUE_W-1:0];
  assign b_index = b_done[QUEUE_W-1:0];
  assign outstanding = issued - b_done;

  always_ff @(posedge clk) begin
    if (burst_issue) begin
      queue_ring[issued[QUEUE_W-1:0]]   <= burst_ring;
      queue_header[issued[QUEUE_W-1:0]] <= burst_header;
      queue_beats[issued[QUEUE_W-1:0]]  <= burst_beats;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued  <= '0;
      aw_done <= '0;
      b_done  <= '0;
    end else begin
      issued  <= issued + (QUEUE_W + 1)'(burst_issue);
      aw_done <= aw_done + (QUEUE_W + 1)'(aw_handshake);
      b_done  <= b_done + (QUEUE_W + 1)'(b_handshake);
    end
  end

  // Keep the last address transfer for the payload-then-header order
  logic last_aw_payload;
  logic [RING_BITS-1:0] last_aw_ring;
  logic [AXI_ADDR_W-9:0] last_aw_slot;
  logic last_issue_payload;
  logic [RING_BITS-1:0] last_issue_ring;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_aw_payload <= 1'b0;
      last_aw_ring <= '0;
      last_aw_slot <= '0;
      last_issue_payload <= 1'b0;
      last_issue_ring <= '0;
    end else begin
      if (aw_handshake) begin
        last_aw_payload <= !queue_header[aw_index];
        last_aw_ring <= queue_ring[aw_index];
        last_aw_slot <= m_axi_awaddr[AXI_ADDR_W-1:8];
      end
      if (burst_issue) begin
        last_issue_payload <= !burst_header;
        last_issue_ring <= burst_ring;
      end
    end
  end

  // Per ring: records in staging order, and the record balance
  logic [BEAT_W-1:0] staged_beats[RINGS][STAGE_DEPTH];
  logic [STAGE_W-1:0] staged_head[RINGS];
  logic [STAGE_W:0] staged_count[RINGS];
  logic [RINGS-1:0] staged_start;
  logic [BEAT_W-1:0] head_beats[RINGS];
  logic [BALANCE_W-1:0] balance_base[RINGS];
  logic [BALANCE_W-1:0] balance[RINGS];
  logic [BALANCE_W-1:0] in_flight[RINGS];
  logic [BALANCE_W-1:0] headers_pending[RINGS];
  logic [RINGS-1:0] header_open;
  logic [DELTA_W-1:0] last_drops[RINGS];
  logic [DELTA_W-1:0] last_producer[RINGS];
  logic [DELTA_W-1:0] drop_step[RINGS];
  logic [DELTA_W-1:0] producer_step[RINGS];
  logic [RINGS-1:0] drops_saturated;
  logic [RINGS-1:0] accept_here;
  logic [RINGS-1:0] header_issue_here;
  logic [RINGS-1:0] header_answer_here;
  logic [RINGS-1:0] header_good_answer;
  logic [RINGS-1:0] last_good_answer;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      logic [DELTA_W-1:0] producer_now;

      accept_here[ring] = record_accept && !record_discard && (record_ring == RING_BITS'(ring));
      staged_start[ring] = accepted_record && (accepted_ring == RING_BITS'(ring)) && intake_copy &&
          (intake_ring == RING_BITS'(ring));
      head_beats[ring] = staged_beats[ring][staged_head[ring]];
      header_issue_here[ring] = burst_issue && burst_header && (burst_ring == RING_BITS'(ring));
      header_answer_here[ring] = b_handshake && queue_header[b_index] &&
          (queue_ring[b_index] == RING_BITS'(ring));
      header_good_answer[ring] = header_answer_here[ring] && !m_axi_bresp[1] &&
          !ring_status[ring].halted;

      // A switch moves the count to LAST_PRODUCER in the same cycle as it clears PRODUCER
      producer_now = ring_status[ring].switched ? ring_status[ring].last_producer[DELTA_W-1:0] :
          ring_status[ring].producer[DELTA_W-1:0];
      producer_step[ring] = producer_now - last_producer[ring];
      drop_step[ring] = ring_status[ring].drops[DELTA_W-1:0] - last_drops[ring];
      drops_saturated[ring] = (ring_status[ring].drops == '1);

      balance[ring] = balance_base[ring] - BALANCE_W'(drop_step[ring]) -
          BALANCE_W'(producer_step[ring]);
      in_flight[ring] = BALANCE_W'(intake_copy && (intake_ring == RING_BITS'(ring))) +
          BALANCE_W'(stage_count[ring]) + headers_pending[ring] - BALANCE_W'(header_open[ring]);
    end
  end

  always_ff @(posedge clk) begin
    for (int ring = 0; ring < RINGS; ring++) begin
      if (staged_start[ring]) begin
        staged_beats[ring][STAGE_W'(staged_head[ring]+STAGE_W'(staged_count[ring]))] <=
            accepted_beats;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ring = 0; ring < RINGS; ring++) begin
        staged_head[ring] <= '0;
        staged_count[ring] <= '0;
        balance_base[ring] <= '0;
        headers_pending[ring] <= '0;
        header_open[ring] <= 1'b0;
        last_drops[ring] <= '0;
        last_producer[ring] <= '0;
        last_good_answer[ring] <= 1'b0;
      end
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (stage_pop[ring]) begin
          staged_head[ring] <= staged_head[ring] + 1'b1;
        end
        staged_count[ring] <= staged_count[ring] + (STAGE_W + 1)'(staged_start[ring]) -
            (STAGE_W + 1)'(stage_pop[ring]);
        balance_base[ring] <= balance[ring] + BALANCE_W'(accept_here[ring]);
        headers_pending[ring] <= headers_pending[ring] + BALANCE_W'(header_issue_here[ring]) -
            BALANCE_W'(header_answer_here[ring]);
        if (header_issue_here[ring]) begin
          header_open[ring] <= 1'b1;
        end else if (stage_pop[ring]) begin
          header_open[ring] <= 1'b0;
        end
        last_drops[ring] <= ring_status[ring].drops[DELTA_W-1:0];
        last_producer[ring] <= ring_status[ring].producer[DELTA_W-1:0];
        last_good_answer[ring] <= header_good_answer[ring];
      end
    end
  end

`ifdef FORMAL

  // Proof forms: immediate assertions, with the previous cycle kept in registers
  logic checking;
  logic record_stalled;
  logic aw_stalled;
  logic w_stalled;
  logic [AXI_ADDR_W-1:0] last_awaddr;
  logic [7:0] last_awlen;
  logic [2:0] last_awsize;
  logic [1:0] last_awburst;
  logic [AXI_ID_W-1:0] last_awid;
  logic [AXI_DATA_W-1:0] last_wdata;
  logic last_wlast;
  logic [7:0] last_wstrb;

  always_ff @(posedge clk) begin
    checking <= rst_n;
    record_stalled <= record_valid && !record_ready;
    aw_stalled <= m_axi_awvalid && !m_axi_awready;
    w_stalled <= m_axi_wvalid && !m_axi_wready;
    last_awaddr <= m_axi_awaddr;
    last_awlen <= m_axi_awlen;
    last_awsize <= m_axi_awsize;
    last_awburst <= m_axi_awburst;
    last_awid <= m_axi_awid;
    last_wdata <= m_axi_wdata;
    last_wlast <= m_axi_wlast;
    last_wstrb <= m_axi_wstrb;
  end

  // Environment
  always_comb begin
    if (rst_n) begin
      as_response_after_burst : assume (!m_axi_bvalid || (aw_done != b_done));
      as_response_code : assume (!m_axi_bvalid || (m_axi_bresp != RESP_EXOKAY));
      as_claim_free : assume (!claim_valid || payload_free[claim_buffer]);
    end
  end

  always_comb begin
    if (rst_n && checking && record_stalled) begin
      as_record_held : assume (record_valid);
    end
  end

  // Accounting and order, per ring
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    always_comb begin
      if (rst_n) begin
        a_count_balance : assert (drops_saturated[ring] || (balance[ring] == in_flight[ring]));
        a_count_producer_step : assert (producer_step[ring] <= DELTA_W'(1));
        a_count_producer_on_header : assert ((producer_step[ring] == '0) || last_good_answer[ring]);
        a_count_switch_clears :
        assert (!ring_status[ring].switched || (ring_status[ring].producer == '0));
        a_count_pop_staged : assert (!stage_pop[ring] || (staged_count[ring] != '0));
        a_order_staged_fits : assert (staged_count[ring] <= (STAGE_W + 1)'(STAGE_DEPTH));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_count_discard_quiet : assert (!accepted_discard || !intake_copy);
      a_order_payload_burst :
      assert (!burst_issue || burst_header ||
          ((head_beats[burst_ring] != '0) && (burst_beats == head_beats[burst_ring])));
      a_order_header_burst :
      assert (!burst_issue || !burst_header || (burst_beats == BEAT_W'(HEADER_BEATS)));
      a_order_payload_first :
      assert (!burst_issue || !burst_header || (head_beats[burst_ring] == '0) ||
          (last_issue_payload && (last_issue_ring == burst_ring)));
      a_order_header_next :
      assert (!burst_issue || !last_issue_payload ||
          (burst_header && (burst_ring == last_issue_ring)));
      a_order_no_stray_payload :
      assert (!burst_issue || !burst_header || (head_beats[burst_ring] != '0) ||
          !last_issue_payload);
      a_order_same_slot :
      assert (!aw_handshake || !last_aw_payload || (queue_header[aw_index] &&
          (queue_ring[aw_index] == last_aw_ring) &&
          (m_axi_awaddr[AXI_ADDR_W-1:8] == last_aw_slot)));
    end
  end

  // Bus
  always_comb begin
    if (rst_n) begin
      a_bus_outstanding : assert (outstanding <= (QUEUE_W + 1)'(MAX_OUTSTANDING));
      a_bus_aw_started : assert (!m_axi_awvalid || (aw_done != issued));
      a_bus_aw_shape :
      assert (!m_axi_awvalid || ((m_axi_awlen == 8'(queue_beats[aw_index] - 1'b1)) &&
          (m_axi_awaddr[7:0] == (queue_header[aw_index] ? 8'd0 : 8'(PAYLOAD_OFFSET)))));
    end
  end

  always_comb begin
    if (rst_n && checking && aw_stalled) begin
      a_bus_aw_held :
      assert (m_axi_awvalid && (m_axi_awaddr == last_awaddr) && (m_axi_awlen == last_awlen) &&
          (m_axi_awsize == last_awsize) && (m_axi_awburst == last_awburst) &&
          (m_axi_awid == last_awid));
    end
    if (rst_n && checking && w_stalled) begin
      a_bus_w_held :
      assert (m_axi_wvalid && (m_axi_wdata == last_wdata) && (m_axi_wlast == last_wlast) &&
          (m_axi_wstrb == last_wstrb));
    end
  end

`else

  // Simulation forms: concurrent assertions
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Environment
  as_response_after_burst :
  assume property (m_axi_bvalid |-> aw_done != b_done)
  else $error("%m: write response before its burst was sent");

  as_response_code :
  assume property (m_axi_bvalid |-> m_axi_bresp != RESP_EXOKAY)
  else $error("%m: EXOKAY response to a normal write");

  as_claim_free :
  assume property (claim_valid |-> payload_free[claim_buffer])
  else $error("%m: claim of a buffer in use");

  as_record_held :
  assume property (record_valid && !record_ready |=> record_valid)
  else $error("%m: record withdrawn before ready");

  // Accounting and order, per ring
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    a_count_balance :
    assert property (drops_saturated[ring] || (balance[ring] == in_flight[ring]))
    else
      $error(
          "%m: ring %0d holds %0d records but accounts for %0d",
          ring,
          in_flight[ring],
          balance[ring]
      );

    a_count_producer_step :
    assert property (producer_step[ring] <= DELTA_W'(1))
    else $error("%m: producer index of ring %0d moved by %0d", ring, producer_step[ring]);

    a_count_producer_on_header :
    assert property (producer_step[ring] != '0 |-> last_good_answer[ring])
    else $error("%m: producer index of ring %0d moved without a header response", ring);

    a_count_switch_clears :
    assert property (ring_status[ring].switched |-> ring_status[ring].producer == '0)
    else $error("%m: switch of ring %0d left the producer index set", ring);

    a_count_pop_staged :
    assert property (stage_pop[ring] |-> staged_count[ring] != '0)
    else $error("%m: ring %0d popped an empty staging queue", ring);

    a_order_staged_fits :
    assert property (staged_count[ring] <= (STAGE_W + 1)'(STAGE_DEPTH))
    else $error("%m: ring %0d staged more records than it holds", ring);
  end

  a_count_discard_quiet :
  assert property (accepted_discard |-> !intake_copy)
  else $error("%m: discard copied into staging");

  a_order_payload_burst :
  assert property (burst_issue && !burst_header |->
      (head_beats[burst_ring] != '0) && (burst_beats == head_beats[burst_ring]))
  else
    $error(
        "%m: payload burst of %0d beats for a record of %0d", burst_beats, head_beats[burst_ring]
    );

  a_order_header_burst :
  assert property (burst_issue && burst_header |-> burst_beats == BEAT_W'(HEADER_BEATS))
  else $error("%m: header burst of %0d beats", burst_beats);

  a_order_payload_first :
  assert property (burst_issue && burst_header && (head_beats[burst_ring] != '0) |->
      last_issue_payload && (last_issue_ring == burst_ring))
  else $error("%m: header burst before its payload burst");

  a_order_header_next :
  assert property (burst_issue && last_issue_payload |->
      burst_header && (burst_ring == last_issue_ring))
  else $error("%m: payload burst not followed by its header burst");

  a_order_no_stray_payload :
  assert property (burst_issue && burst_header && (head_beats[burst_ring] == '0) |->
      !last_issue_payload)
  else $error("%m: payload burst for a header-only record");

  a_order_same_slot :
  assert property (aw_handshake && last_aw_payload |-> queue_header[aw_index] &&
      (queue_ring[aw_index] == last_aw_ring) && (m_axi_awaddr[AXI_ADDR_W-1:8] == last_aw_slot))
  else $error("%m: header burst not in the slot of its payload");

  // Bus
  a_bus_outstanding :
  assert property (outstanding <= (QUEUE_W + 1)'(MAX_OUTSTANDING))
  else $error("%m: %0d bursts outstanding", outstanding);

  a_bus_aw_started :
  assert property (m_axi_awvalid |-> aw_done != issued)
  else $error("%m: address transfer without a burst");

  a_bus_aw_shape :
  assert property (m_axi_awvalid |-> (m_axi_awlen == 8'(queue_beats[aw_index] - 1'b1)) &&
      (m_axi_awaddr[7:0] == (queue_header[aw_index] ? 8'd0 : 8'(PAYLOAD_OFFSET))))
  else $error("%m: address transfer does not match its burst");

  a_bus_aw_held :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awsize
  ) && $stable(
      m_axi_awburst
  ) && $stable(
      m_axi_awid
  ))
  else $error("%m: address transfer changed while stalled");

  a_bus_w_held :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ) && $stable(
      m_axi_wstrb
  ))
  else $error("%m: data transfer changed while stalled");

`endif

endmodule

// Record writer

module wr_dma
  import wr_pkg::*;
#(
    parameter int unsigned RINGS = NUM_RINGS,
    parameter int unsigned STAGE_DEPTH = 8
) (
    input  logic                              clk,
    input  logic                              rst_n,
           wr_record_if.sink                  records,
           wr_payload_if.dma                  payload,
           wr_ring_if.dma                     rings,
    output logic             [  AXI_ID_W-1:0] m_axi_awid,
    output logic             [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic             [           7:0] m_axi_awlen,
    output logic             [           2:0] m_axi_awsize,
    output logic             [           1:0] m_axi_awburst,
    output logic                              m_axi_awlock,
    output logic             [           3:0] m_axi_awcache,
    output logic             [           2:0] m_axi_awprot,
    output logic             [           3:0] m_axi_awqos,
    output logic             [           3:0] m_axi_awregion,
    output logic                              m_axi_awvalid,
    input  logic                              m_axi_awready,
    output logic             [AXI_DATA_W-1:0] m_axi_wdata,
    output logic             [           7:0] m_axi_wstrb,
    output logic                              m_axi_wlast,
    output logic                              m_axi_wvalid,
    input  logic                              m_axi_wready,
    input  logic             [  AXI_ID_W-1:0] m_axi_bid,
    input  logic             [           1:0] m_axi_bresp,
    input  logic                              m_axi_bvalid,
    output logic                              m_axi_bready
);

  localparam int unsigned RING_BITS = (RINGS > 1) ? $clog2(RINGS) : 1;
  localparam int unsigned STAGE_W = $clog2(STAGE_DEPTH);
  localparam int unsigned ENTRY_BEATS = 32;
  localparam int unsigned BEAT_W = $clog2(ENTRY_BEATS);
  localparam int unsigned HEADER_BEATS = RECORD_HEADER_BYTES / 8;
  localparam int unsigned PAYLOAD_BEATS = MAX_PAYLOAD_BYTES / 8;
  localparam int unsigned PAYLOAD_BEAT_W = $clog2(PAYLOAD_BEATS + 1);
  localparam int unsigned STAGE_ADDR_W = RING_BITS + STAGE_W + BEAT_W;

  // Payload buffers
  logic [AXI_DATA_W-1:0] payload_data[PAYLOAD_BUFFERS][PAYLOAD_BEATS];
  logic [PAYLOAD_BEAT_W-1:0] payload_beats[PAYLOAD_BUFFERS];
  logic [PAYLOAD_BUFFERS-1:0] claimed;
  logic [PAYLOAD_BUFFERS-1:0] release_buffer;

  assign payload.free = ~claimed;
  assign payload.beat_ready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claimed <= '0;
      for (int buffer = 0; buffer < PAYLOAD_BUFFERS; buffer++) begin
        payload_beats[buffer] <= '0;
      end
    end else begin
      for (int buffer = 0; buffer < PAYLOAD_BUFFERS; buffer++) begin
        if (payload.claim_valid && (payload.claim_buffer == BUF_ID_W'(buffer))) begin
          claimed[buffer] <= 1'b1;
          payload_beats[buffer] <= '0;
        end else begin
          if (release_buffer[buffer]) begin
            claimed[buffer] <= 1'b0;
          end
          if (payload.beat_valid && (payload.beat_buffer == BUF_ID_W'(buffer)) &&
              (payload_beats[buffer] < PAYLOAD_BEAT_W'(PAYLOAD_BEATS))) begin
            payload_beats[buffer] <= payload_beats[buffer] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (payload.beat_valid &&
        (payload_beats[payload.beat_buffer] < PAYLOAD_BEAT_W'(PAYLOAD_BEATS))) begin
      payload_data[payload.beat_buffer][payload_beats[payload.beat_buffer][BEAT_W-2:0]] <=
          payload.beat_data;
    end
  end

  // Staging queues, one per ring
  logic [STAGE_W-1:0] stage_head[RINGS];
  logic [STAGE_W-1:0] stage_tail[RINGS];
  logic [STAGE_W:0] stage_count[RINGS];
  logic [BEAT_W-1:0] stage_payload_beats[RINGS][STAGE_DEPTH];
  logic [RINGS-1:0] stage_push;
  logic [RINGS-1:0] stage_pop;
  logic [RINGS-1:0] stage_full;
  logic [RINGS-1:0] stage_empty;
  logic [BEAT_W-1:0] head_payload_beats[RINGS];

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      stage_full[ring] = (stage_count[ring] == (STAGE_W + 1)'(STAGE_DEPTH));
      stage_empty[ring] = (stage_count[ring] == '0);
      head_payload_beats[ring] = stage_payload_beats[ring][stage_head[ring]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ring = 0; ring < RINGS; ring++) begin
        stage_head[ring]  <= '0;
        stage_tail[ring]  <= '0;
        stage_count[ring] <= '0;
      end
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (stage_push[ring]) begin
          stage_tail[ring] <= stage_tail[ring] + 1'b1;
        end
        if (stage_pop[ring]) begin
          stage_head[ring] <= stage_head[ring] + 1'b1;
        end
        stage_count[ring] <= stage_count[ring] + (STAGE_W + 1)'(stage_push[ring]) -
            (STAGE_W + 1)'(stage_pop[ring]);
      end
    end
  end

  // Staging memory: port A copies records in, port B feeds the bus
  logic stage_write;
  logic [STAGE_ADDR_W-1:0] stage_write_addr;
  logic [AXI_DATA_W-1:0] stage_write_data;
  logic stage_read;
  logic [STAGE_ADDR_W-1:0] stage_read_addr;
  logic [AXI_DATA_W-1:0] stage_read_data;
  // Port A only writes
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXI_DATA_W-1:0] stage_unused_data;
  /* verilator lint_on UNUSEDSIGNAL */

  wr_ram_2p #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(RINGS * STAGE_DEPTH * ENTRY_BEATS)
  ) u_stage_ram (
      .clk    (clk),
      .a_en   (stage_write),
      .a_we   (1'b1),
      .a_addr (stage_write_addr),
      .a_wdata(stage_write_data),
      .a_wmask('1),
      .a_rdata(stage_unused_data),
      .b_en   (stage_read),
      .b_we   (1'b0),
      .b_addr (stage_read_addr),
      .b_wdata('0),
      .b_wmask('0),
      .b_rdata(stage_read_data)
  );

  // Take records in
  typedef enum logic [1:0] {
    INTAKE_IDLE,
    INTAKE_COPY
  } intake_state_e;

  intake_state_e intake_state;
  logic [RING_BITS-1:0] intake_ring;
  logic [STAGE_W-1:0] intake_slot;
  logic [BEAT_W-1:0] intake_beat;
  logic [BEAT_W-1:0] intake_last_beat;
  logic intake_has_payload;
  logic [BUF_ID_W-1:0] intake_buffer;
  logic [4*AXI_DATA_W-1:0] intake_header;
  logic [RING_BITS-1:0] request_ring;
  logic [RINGS-1:0] ring_accepting;
  logic request_accept;
  logic request_drop;
  logic request_stage;
  logic [RINGS-1:0] intake_drop;

  assign request_ring = records.record.header.channel[CHANNEL_W-1-:RING_BITS];
  assign records.ready = rst_n && (intake_state == INTAKE_IDLE);
  assign request_accept = records.valid && records.ready;
  assign request_drop = request_accept && !records.record.discard &&
      (!ring_accepting[request_ring] || stage_full[request_ring]);
  assign request_stage = request_accept && !records.record.discard && !request_drop;

  always_comb begin
    intake_drop = '0;
    if (request_drop) begin
      intake_drop[request_ring] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_state <= INTAKE_IDLE;
      intake_ring <= '0;
      intake_slot <= '0;
      intake_beat <= '0;
      intake_last_beat <= '0;
      intake_has_payload <= 1'b0;
      intake_buffer <= '0;
    end else begin
      unique case (intake_state)
        INTAKE_IDLE: begin
          if (request_stage) begin
            intake_state <= INTAKE_COPY;
            intake_ring <= request_ring;
            intake_slot <= stage_tail[request_ring];
            intake_beat <= '0;
            intake_has_payload <= records.record.has_payload;
            intake_buffer <= records.record.buffer;
            if (records.record.has_payload) begin
              intake_last_beat <= BEAT_W'(HEADER_BEATS) +
                  BEAT_W'(payload_beats[records.record.buffer]) - 1'b1;
            end else begin
              intake_last_beat <= BEAT_W'(HEADER_BEATS - 1);
            end
          end
        end
        default: begin
          intake_beat <= intake_beat + 1'b1;
          if (intake_beat == intake_last_beat) begin
            intake_state <= INTAKE_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (request_stage) begin
      intake_header <= records.record.header;
    end
  end

  always_ff @(posedge clk) begin
    if ((intake_state == INTAKE_COPY) && (intake_beat == intake_last_beat)) begin
      stage_payload_beats[intake_ring][intake_slot] <= intake_has_payload ?
          (intake_last_beat - BEAT_W'(HEADER_BEATS - 1)) : '0;
    end
  end

  assign stage_write = (intake_state == INTAKE_COPY);
  assign stage_write_addr = {intake_ring, intake_slot, intake_beat};

  always_comb begin
    if (intake_beat < BEAT_W'(HEADER_BEATS)) begin
      stage_write_data = intake_header[intake_beat[1:0]*AXI_DATA_W+:AXI_DATA_W];
    end else begin
      stage_write_data = payload_data[intake_buffer][4'(intake_beat-BEAT_W'(HEADER_BEATS))];
    end
  end

  always_comb begin
    stage_push = '0;
    if ((intake_state == INTAKE_COPY) && (intake_beat == intake_last_beat)) begin
      stage_push[intake_ring] = 1'b1;
    end
  end

  // Free payload buffers once copied, dropped or discarded
  always_comb begin
    release_buffer = '0;
    if (request_accept &&
        (records.record.discard || (request_drop && records.record.has_payload))) begin
      release_buffer[records.record.buffer] = 1'b1;
    end
    if ((intake_state == INTAKE_COPY) && (intake_beat == intake_last_beat) &&
        intake_has_payload) begin
      release_buffer[intake_buffer] = 1'b1;
    end
  end

  // Write staged records to the rings
  wr_dma_writer #(
      .RINGS       (RINGS),
      .STAGE_DEPTH (STAGE_DEPTH),
      .ENTRY_BEATS (ENTRY_BEATS),
      .STAGE_ADDR_W(STAGE_ADDR_W)
  ) u_writer (
      .clk               (clk),
      .rst_n             (rst_n),
      .rings             (rings),
      .stage_empty       (stage_empty),
      .stage_head        (stage_head),
      .head_payload_beats(head_payload_beats),
      .stage_pop         (stage_pop),
      .intake_drop       (intake_drop),
      .ring_accepting    (ring_accepting),
      .stage_read        (stage_read),
      .stage_read_addr   (stage_read_addr),
      .stage_read_data   (stage_read_data),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awqos       (m_axi_awqos),
      .m_axi_awregion    (m_axi_awregion),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready)
  );

endmodule

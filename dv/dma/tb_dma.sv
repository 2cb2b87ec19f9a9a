// Record writer testbench wrapper

module tb_dma
  import wr_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,

    // Records
    input  logic                            record_valid,
    output logic                            record_ready,
    input  logic [255:0]                    record_header,
    input  logic                            record_has_payload,
    input  logic                            record_discard,
    input  logic                            record_buffer,

    // Payload
    output logic [1:0]                      payload_free,
    input  logic                            claim_valid,
    input  logic                            claim_buffer,
    input  logic                            beat_valid,
    output logic                            beat_ready,
    input  logic                            beat_buffer,
    input  logic [63:0]                     beat_data,
    input  logic                            beat_last,

    // Ring settings
    input  logic [NUM_RINGS*64-1:0]         ring_base,
    input  logic [NUM_RINGS*4-1:0]          ring_size,
    input  logic [NUM_RINGS*16-1:0]         ring_consumer,
    input  logic [NUM_RINGS*16-1:0]         ring_coalesce_count,
    input  logic [NUM_RINGS*32-1:0]         ring_coalesce_timeout,
    input  logic [NUM_RINGS-1:0]            ring_apply,
    input  logic [NUM_RINGS-1:0]            ring_restart,

    // Ring state
    output logic [NUM_RINGS*16-1:0]         ring_producer,
    output logic [NUM_RINGS*16-1:0]         ring_last_producer,
    output logic [NUM_RINGS*32-1:0]         ring_drops,
    output logic [NUM_RINGS-1:0]            ring_halted,
    output logic [NUM_RINGS*2-1:0]          ring_error_response,
    output logic [NUM_RINGS*64-1:0]         ring_error_address,
    output logic [NUM_RINGS-1:0]            ring_irq,
    output logic [NUM_RINGS-1:0]            ring_applied,
    output logic [NUM_RINGS-1:0]            ring_switched,

    // AXI4 manager
    output logic [AXI_ID_W-1:0]             m_axi_awid,
    output logic [AXI_ADDR_W-1:0]           m_axi_awaddr,
    output logic [7:0]                      m_axi_awlen,
    output logic [2:0]                      m_axi_awsize,
    output logic [1:0]                      m_axi_awburst,
    output logic                            m_axi_awvalid,
    input  logic                            m_axi_awready,
    output logic [AXI_DATA_W-1:0]           m_axi_wdata,
    output logic [7:0]                      m_axi_wstrb,
    output logic                            m_axi_wlast,
    output logic                            m_axi_wvalid,
    input  logic                            m_axi_wready,
    input  logic [AXI_ID_W-1:0]             m_axi_bid,
    input  logic [1:0]                      m_axi_bresp,
    input  logic                            m_axi_bvalid,
    output logic                            m_axi_bready
);

  wr_record_if  records ();
  wr_payload_if payload ();
  wr_ring_if    rings ();

  /* verilator lint_off UNUSEDSIGNAL */
  // Constant AXI attributes are checked by the harness through the ports it uses
  logic       unused_awlock;
  logic [3:0] unused_awcache;
  logic [2:0] unused_awprot;
  logic [3:0] unused_awqos;
  logic [3:0] unused_awregion;
  /* verilator lint_on UNUSEDSIGNAL */

  // Flatten the interfaces
  assign records.valid = record_valid;
  assign record_ready = records.ready;
  assign records.record.header = record_header;
  assign records.record.has_payload = record_has_payload;
  assign records.record.discard = record_discard;
  assign records.record.buffer = record_buffer;

  assign payload_free = payload.free;
  assign payload.claim_valid = claim_valid;
  assign payload.claim_buffer = claim_buffer;
  assign payload.beat_valid = beat_valid;
  assign beat_ready = payload.beat_ready;
  assign payload.beat_buffer = beat_buffer;
  assign payload.beat_data = beat_data;
  assign payload.beat_last = beat_last;

  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      rings.cfg[ring].base = ring_base[ring*64+:64];
      rings.cfg[ring].size_log2 = {1'b0, ring_size[ring*4+:4]};
      rings.cfg[ring].consumer = ring_consumer[ring*16+:16];
      rings.cfg[ring].coalesce_count = ring_coalesce_count[ring*16+:16];
      rings.cfg[ring].coalesce_timeout = ring_coalesce_timeout[ring*32+:32];
      ring_producer[ring*16+:16] = rings.status[ring].producer;
      ring_last_producer[ring*16+:16] = rings.status[ring].last_producer;
      ring_drops[ring*32+:32] = rings.status[ring].drops;
      ring_halted[ring] = rings.status[ring].halted;
      ring_error_response[ring*2+:2] = rings.status[ring].error_response;
      ring_error_address[ring*64+:64] = rings.status[ring].error_address;
      ring_irq[ring] = rings.status[ring].irq_records;
      ring_applied[ring] = rings.status[ring].applied;
      ring_switched[ring] = rings.status[ring].switched;
    end
  end

  assign rings.apply = ring_apply;
  assign rings.restart = ring_restart;

  wr_dma u_dma (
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
      .m_axi_awlock  (unused_awlock),
      .m_axi_awcache (unused_awcache),
      .m_axi_awprot  (unused_awprot),
      .m_axi_awqos   (unused_awqos),
      .m_axi_awregion(unused_awregion),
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

endmodule

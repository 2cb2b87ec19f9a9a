// Wallowa-RX top level

module wr_top
  import wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // IQ stream from the radio
    input  logic              s_axis_tvalid,
    output logic              s_axis_tready,
    input  logic [AXIS_W-1:0] s_axis_tdata,

    // IQ stream from the second antenna
    input  logic              s_axis_b_tvalid,
    output logic              s_axis_b_tready,
    input  logic [AXIS_W-1:0] s_axis_b_tdata,

    // Record writes, AXI4 manager
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic [           3:0] m_axi_awregion,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [           7:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,

    // Host registers, APB4 target
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Time and interrupts
    input  logic pps,
    output logic irq_records,
    output logic irq_events
);

  // Unit boundaries
  wr_sample_if samples ();
  wr_sample_if samples_b ();
  wr_frame_if frames ();
  wr_token_if tokens ();
  wr_tap_if taps ();
  wr_window_if windows ();
  wr_detect_if detections ();
  wr_event_if tsrch_events ();
  wr_event_if trk_events ();
  wr_event_if fsync_events ();
  wr_event_if vit_events ();
  wr_symbol_if symbols ();
  wr_vitjob_if vit_jobs ();
  wr_payload_if payload ();
  wr_record_if records ();
  wr_host_if host ();
  wr_ring_if rings ();
  wr_node_update_if node_updates ();
  wr_node_host_if node_host ();

  // Global settings and status
  global_cfg_t               global_cfg;
  logic        [STAMP_W-1:0] timebase;
  logic                      overflow_event;
  logic        [       31:0] power_level;
  logic        [       15:0] gain_level;
  logic                      missed_window;
  logic                      late_result;

  // Antenna B front end and pairing status
  logic                      overflow_event_b;
  logic        [       31:0] power_level_b;
  logic        [       15:0] gain_level_b;
  logic                      b_slip;
  logic                      b_lost;
  logic                      b_paired;

  // Front end
  wr_ingress u_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .samples       (samples),
      .global_cfg    (global_cfg),
      .timebase      (timebase),
      .overflow_event(overflow_event),
      .power_level   (power_level),
      .gain_level    (gain_level)
  );

  wr_ingress_b u_ingress_b (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_b_tvalid),
      .s_axis_tready (s_axis_b_tready),
      .s_axis_tdata  (s_axis_b_tdata),
      .samples       (samples_b),
      .global_cfg    (global_cfg),
      .overflow_event(overflow_event_b),
      .power_level   (power_level_b),
      .gain_level    (gain_level_b)
  );

  wr_chan u_chan (
      .clk       (clk),
      .rst_n     (rst_n),
      .samples   (samples),
      .samples_b (samples_b),
      .global_cfg(global_cfg),
      .frames    (frames),
      .b_slip    (b_slip),
      .b_lost    (b_lost),
      .b_paired  (b_paired)
  );

  wr_ddc u_ddc (
      .clk   (clk),
      .rst_n (rst_n),
      .frames(frames),
      .tokens(tokens),
      .taps  (taps)
  );

  // Search
  wr_acqbuf u_acqbuf (
      .clk    (clk),
      .rst_n  (rst_n),
      .taps   (taps),
      .windows(windows)
  );

  wr_fft u_fft (
      .clk          (clk),
      .rst_n        (rst_n),
      .windows      (windows),
      .detections   (detections),
      .missed_window(missed_window)
  );

  // Demodulation lane
  wr_tsrch u_tsrch (
      .clk   (clk),
      .rst_n (rst_n),
      .taps  (taps),
      .events(tsrch_events)
  );

  wr_trk u_trk (
      .clk    (clk),
      .rst_n  (rst_n),
      .taps   (taps),
      .symbols(symbols),
      .events (trk_events)
  );

  wr_fsync u_fsync (
      .clk    (clk),
      .rst_n  (rst_n),
      .taps   (taps),
      .symbols(symbols),
      .jobs   (vit_jobs),
      .events (fsync_events)
  );

  // Decode
  wr_vit u_vit (
      .clk    (clk),
      .rst_n  (rst_n),
      .taps   (taps),
      .jobs   (vit_jobs),
      .payload(payload),
      .events (vit_events)
  );

  // Control
  wr_ctx u_ctx (
      .clk         (clk),
      .rst_n       (rst_n),
      .frames      (frames),
      .tokens      (tokens),
      .detections  (detections),
      .tsrch_events(tsrch_events),
      .trk_events  (trk_events),
      .fsync_events(fsync_events),
      .vit_events  (vit_events),
      .records     (records),
      .host        (host),
      .updates     (node_updates),
      .late_result (late_result)
  );

  // Records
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

  // Registers and timebase
  wr_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .pps           (pps),
      .host          (host),
      .rings         (rings),
      .node_memory   (node_host),
      .global_cfg    (global_cfg),
      .timebase      (timebase),
      .overflow_event(overflow_event),
      .power_level   (power_level),
      .gain_level    (gain_level),
      .missed_window (missed_window),
      .late_result   (late_result),
      .overflow_event_b(overflow_event_b),
      .power_level_b (power_level_b),
      .gain_level_b  (gain_level_b),
      .b_slip        (b_slip),
      .b_lost        (b_lost),
      .b_paired      (b_paired),
      .irq_records   (irq_records),
      .irq_events    (irq_events)
  );

  // Node memory
  wr_node u_node (
      .clk    (clk),
      .rst_n  (rst_n),
      .updates(node_updates),
      .host   (node_host)
  );

endmodule

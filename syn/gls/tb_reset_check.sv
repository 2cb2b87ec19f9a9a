// Netlist reset check

`default_nettype none

`timescale 1ns / 10ps

module tb_reset_check
  import wr_pkg::*;
#(
    parameter int unsigned RESET_CYCLES = 16,
    parameter int unsigned CHECK_CYCLES = 4000
);

  localparam int unsigned CONTROL_W = 8;
  localparam int unsigned PAYLOAD_W = 7;
  localparam logic [APB_ADDR_W-1:0] EPOCH_ADDR = APB_ADDR_W'(32'h028);
  localparam int unsigned REPORT_EVERY = 1000;
  localparam int unsigned APB_TIMEOUT = 16;
  localparam logic [AXIS_W-1:0] SAMPLE = {16'hFF9C, 16'h0064};

  logic                         clk;
  logic                         rst_n;
  logic                         psel;
  logic                         penable;
  logic        [APB_ADDR_W-1:0] paddr;
  logic        [APB_DATA_W-1:0] prdata;
  logic                         pready;
  logic                         pslverr;
  logic                         s_axis_tvalid;
  logic                         s_axis_tready;
  logic        [    AXIS_W-1:0] s_axis_tdata;
  logic                         s_axis_b_tvalid;
  logic                         s_axis_b_tready;
  logic        [    AXIS_W-1:0] s_axis_b_tdata;
  logic                         a_taken;
  logic                         b_taken;
  logic        [  AXI_ID_W-1:0] m_axi_awid;
  logic        [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic        [           7:0] m_axi_awlen;
  logic        [           2:0] m_axi_awsize;
  logic        [           1:0] m_axi_awburst;
  logic                         m_axi_awlock;
  logic        [           3:0] m_axi_awcache;
  logic        [           2:0] m_axi_awprot;
  logic        [           3:0] m_axi_awqos;
  logic        [           3:0] m_axi_awregion;
  logic                         m_axi_awvalid;
  logic        [AXI_DATA_W-1:0] m_axi_wdata;
  logic        [           7:0] m_axi_wstrb;
  logic                         m_axi_wlast;
  logic                         m_axi_wvalid;
  logic                         m_axi_bready;
  logic                         irq_records;
  logic                         irq_events;
  logic        [ CONTROL_W-1:0] controls;
  logic        [ PAYLOAD_W-1:0] payload_unknown;
  int unsigned                  errors;

  // Run the 80 MHz clock
  initial begin
    clk = 1'b0;
    forever #6.25 clk = ~clk;
  end

  wr_top u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_b_tvalid(s_axis_b_tvalid),
      .s_axis_b_tready(s_axis_b_tready),
      .s_axis_b_tdata (s_axis_b_tdata),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awqos    (m_axi_awqos),
      .m_axi_awregion (m_axi_awregion),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (1'b1),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (1'b1),
      .m_axi_bid      ('0),
      .m_axi_bresp    ('0),
      .m_axi_bvalid   (1'b0),
      .m_axi_bready   (m_axi_bready),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (1'b0),
      .paddr          (paddr),
      .pwdata         ('0),
      .pstrb          ('0),
      .pprot          ('0),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .pps            (1'b0),
      .irq_records    (irq_records),
      .irq_events     (irq_events)
  );

  // Offer one sample on each stream, held until its stream takes it
  assign s_axis_tdata   = s_axis_tvalid ? SAMPLE : '0;
  assign s_axis_b_tdata = s_axis_b_tvalid ? SAMPLE : '0;

  always @(posedge clk) begin
    if (s_axis_tvalid && s_axis_tready === 1'b1) begin
      s_axis_tvalid <= 1'b0;
      a_taken       <= 1'b1;
    end
    if (s_axis_b_tvalid && s_axis_b_tready === 1'b1) begin
      s_axis_b_tvalid <= 1'b0;
      b_taken         <= 1'b1;
    end
  end

  // Require known handshakes and interrupts, while AXI payloads may stay unknown until valid
  assign controls = {
    s_axis_tready,
    s_axis_b_tready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    pready,
    pslverr,
    irq_records | irq_events
  };

  assign payload_unknown = {
    $isunknown(
        {
          m_axi_awid,
          m_axi_awsize,
          m_axi_awburst,
          m_axi_awlock,
          m_axi_awcache,
          m_axi_awprot,
          m_axi_awqos,
          m_axi_awregion
        }
    ),
    $isunknown(m_axi_awaddr),
    $isunknown(m_axi_awlen),
    $isunknown(m_axi_wdata),
    $isunknown(m_axi_wstrb),
    $isunknown(m_axi_wlast),
    $isunknown(prdata)
  };

  // Check every control output from the end of reset on
  initial begin
    errors          = 0;
    rst_n           = 1'b0;
    psel            = 1'b0;
    penable         = 1'b0;
    paddr           = '0;
    s_axis_tvalid   = 1'b0;
    s_axis_b_tvalid = 1'b0;
    a_taken         = 1'b0;
    b_taken         = 1'b0;
    $display("reset held for %0d cycles from unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    if ($isunknown(controls) || $isunknown({irq_records, irq_events})) begin
      $display("ERROR in reset: control outputs %b", controls);
      errors++;
    end

    rst_n           = 1'b1;
    s_axis_tvalid   = 1'b1;
    s_axis_b_tvalid = 1'b1;
    $display("sample %h offered on streams A and B in the first cycle after reset", SAMPLE);
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      if ($isunknown(controls) || $isunknown({irq_records, irq_events})) begin
        if (errors < 10) begin
          $display("ERROR cycle %0d after reset: control outputs %b", cycle, controls);
        end
        errors++;
      end
      if (cycle == 0) begin
        $display("first cycle after reset: stream A taken %b, stream B taken %b", a_taken, b_taken);
        if (a_taken !== 1'b1 || b_taken !== 1'b1) begin
          $display("ERROR first cycle after reset: the offered samples were not both taken");
          errors++;
        end
      end
      if (cycle % REPORT_EVERY == 0) begin
        $display(
            "cycle %0d after reset: control outputs %b, payloads unknown %b (aw fields, awaddr awlen wdata wstrb wlast prdata)",
            cycle, controls, payload_unknown);
      end
    end

    // Read EPOCH and require a known answer
    paddr = EPOCH_ADDR;
    psel  = 1'b1;
    @(posedge clk);
    #1;
    penable = 1'b1;
    for (int unsigned wait_cycle = 0; wait_cycle < APB_TIMEOUT; wait_cycle++) begin
      @(posedge clk);
      if (pready !== 1'b0) begin
        break;
      end
    end
    $display("EPOCH read: pready %b pslverr %b prdata %h", pready, pslverr, prdata);
    if ($isunknown({pready, pslverr, prdata}) || pready !== 1'b1) begin
      $display("ERROR EPOCH read: no known answer");
      errors++;
    end
    #1;
    psel    = 1'b0;
    penable = 1'b0;

    if (errors == 0) begin
      $display("PASS reset check: every control output known for %0d cycles after reset",
               CHECK_CYCLES);
    end else begin
      $fatal(1, "FAIL reset check: %0d errors", errors);
    end
    $finish;
  end

endmodule
`default_nettype wire

// Single-port RAM wrapper

module wr_ram_1p #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 1024,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic [ WIDTH-1:0] wmask,
    output logic [ WIDTH-1:0] rdata
);

`ifdef WR_TECH_CELLS
  localparam bit TECH_CELLS = 1'b1;
`else
  localparam bit TECH_CELLS = 1'b0;
`endif

  // Keep small arrays in flops
  localparam bit USE_MACROS = TECH_CELLS && (WIDTH * DEPTH > wr_sram_pkg::FLOP_LIMIT_BITS);

  if (USE_MACROS) begin : g_macros
    wr_sram_1p_array #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .ADDR_W(ADDR_W)
    ) u_array (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .wmask(wmask),
        .rdata(rdata)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // Write with bit mask, read one cycle later
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= (mem[addr] & ~wmask) | (wdata & wmask);
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

endmodule

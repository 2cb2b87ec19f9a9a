// Dual-port RAM wrapper

module wr_ram_2p #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 1024,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,

    // Port A
    input  logic              a_en,
    input  logic              a_we,
    input  logic [ADDR_W-1:0] a_addr,
    input  logic [ WIDTH-1:0] a_wdata,
    input  logic [ WIDTH-1:0] a_wmask,
    output logic [ WIDTH-1:0] a_rdata,

    // Port B
    input  logic              b_en,
    input  logic              b_we,
    input  logic [ADDR_W-1:0] b_addr,
    input  logic [ WIDTH-1:0] b_wdata,
    input  logic [ WIDTH-1:0] b_wmask,
    output logic [ WIDTH-1:0] b_rdata
);

`ifdef WR_TECH_CELLS
  localparam bit TECH_CELLS = 1'b1;
`else
  localparam bit TECH_CELLS = 1'b0;
`endif

  // Keep small arrays in flops
  localparam bit USE_MACROS = TECH_CELLS && (WIDTH * DEPTH > wr_sram_pkg::FLOP_LIMIT_BITS);

  if (USE_MACROS) begin : g_macros
    wr_sram_2p_array #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .ADDR_W(ADDR_W)
    ) u_array (
        .clk    (clk),
        .a_en   (a_en),
        .a_we   (a_we),
        .a_addr (a_addr),
        .a_wdata(a_wdata),
        .a_wmask(a_wmask),
        .a_rdata(a_rdata),
        .b_en   (b_en),
        .b_we   (b_we),
        .b_addr (b_addr),
        .b_wdata(b_wdata),
        .b_wmask(b_wmask),
        .b_rdata(b_rdata)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // Both ports read one cycle later; a read of the word written on the other port is undefined
    always_ff @(posedge clk) begin
      if (a_en) begin
        if (a_we) begin
          mem[a_addr] <= (mem[a_addr] & ~a_wmask) | (a_wdata & a_wmask);
        end else begin
          a_rdata <= mem[a_addr];
        end
      end
      if (b_en) begin
        if (b_we) begin
          mem[b_addr] <= (mem[b_addr] & ~b_wmask) | (b_wdata & b_wmask);
        end else begin
          b_rdata <= mem[b_addr];
        end
      end
    end
  end

endmodule

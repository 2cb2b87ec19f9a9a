// Dual-port RAM wrapper

module wr_ram_2p #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 1024,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,

    // Port A
    input  logic              a_en,
    input  logic              a_we,
    input  logic [ADDR_W-1:0] a_addr,
    input  logic [WIDTH-1:0]  a_wdata,
    input  logic [WIDTH-1:0]  a_wmask,
    output logic [WIDTH-1:0]  a_rdata,

    // Port B
    input  logic              b_en,
    input  logic              b_we,
    input  logic [ADDR_W-1:0] b_addr,
    input  logic [WIDTH-1:0]  b_wdata,
    input  logic [WIDTH-1:0]  b_wmask,
    output logic [WIDTH-1:0]  b_rdata
);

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

endmodule

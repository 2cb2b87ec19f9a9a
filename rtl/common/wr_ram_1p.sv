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
    input  logic [WIDTH-1:0]  wdata,
    input  logic [WIDTH-1:0]  wmask,
    output logic [WIDTH-1:0]  rdata
);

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

endmodule

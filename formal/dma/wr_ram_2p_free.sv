// Dual-port RAM with free read data

// Read data comes from a free input of the proof harness, so every property proved with
// this model holds for any contents of the real RAM.
// The model takes the wrapper's module name so that it replaces the wrapper in the proof.
/* verilator lint_off DECLFILENAME */
module wr_ram_2p #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 1024,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,

    // Port A
    /* verilator lint_off UNUSEDSIGNAL */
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
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Read one cycle later, as the wrapper does
  always_ff @(posedge clk) begin
    if (a_en && !a_we) begin
      a_rdata <= WIDTH'(wr_dma_formal.ram_read_a);
    end
    if (b_en && !b_we) begin
      b_rdata <= WIDTH'(wr_dma_formal.ram_read_b);
    end
  end

endmodule
/* verilator lint_on DECLFILENAME */

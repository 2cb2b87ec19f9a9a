// Single-port array of SRAM macros

module wr_sram_1p_array
  import wr_sram_pkg::*;
#(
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

  // Tiling: banks of words, each a row of macros across the bits
  localparam int unsigned MACRO = pick_sp(WIDTH, DEPTH);
  localparam int unsigned MACRO_WORDS = SP_LIST[MACRO].words;
  localparam int unsigned MACRO_BITS = SP_LIST[MACRO].bits;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int unsigned BANKS = tiles(DEPTH, MACRO_WORDS);
  localparam int unsigned COLUMNS = tiles(WIDTH, MACRO_BITS);
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_BITS;

  logic [MACRO_ADDR_W-1:0] word;
  logic [      BANK_W-1:0] bank_select;
  logic [    PADDED_W-1:0] padded_wdata;
  logic [    PADDED_W-1:0] padded_wmask;
  logic [    PADDED_W-1:0] bank_rdata   [2**BANK_W];

  assign word         = MACRO_ADDR_W'(addr);
  assign padded_wdata = PADDED_W'(wdata);
  assign padded_wmask = PADDED_W'(wmask);

  // Place the macros in banks of words and columns of bits
  for (genvar bank = 0; bank < 2 ** BANK_W; bank++) begin : g_bank
    if (bank < BANKS) begin : g_macros
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        wr_sram_1p_tile #(
            .MACRO(MACRO)
        ) u_tile (
            .clk   (clk),
            .enable(en && (bank_select == BANK_W'(bank))),
            .write (we),
            .addr  (word),
            .wdata (padded_wdata[c*MACRO_BITS+:MACRO_BITS]),
            .wmask (padded_wmask[c*MACRO_BITS+:MACRO_BITS]),
            .rdata (bank_rdata[bank][c*MACRO_BITS+:MACRO_BITS])
        );
      end
    end else begin : g_empty
      assign bank_rdata[bank] = '0;
    end
  end

  // Select the bank that was read, one cycle after the read
  if (BANKS > 1) begin : g_banks
    logic [BANK_W-1:0] read_bank;

    assign bank_select = BANK_W'(addr >> MACRO_ADDR_W);

    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_bank <= bank_select;
      end
    end

    assign rdata = bank_rdata[read_bank][WIDTH-1:0];
  end else begin : g_one_bank
    assign bank_select = '0;
    assign rdata = bank_rdata[0][WIDTH-1:0];
  end

endmodule

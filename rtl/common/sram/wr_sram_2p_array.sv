// Dual-port array of SRAM macros

module wr_sram_2p_array
  import wr_sram_pkg::*;
#(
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

  // Tiling: banks of words, each a row of macros across the bits
  localparam int unsigned MACRO = pick_dp(WIDTH, DEPTH);
  localparam int unsigned MACRO_WORDS = DP_LIST[MACRO].words;
  localparam int unsigned MACRO_BITS = DP_LIST[MACRO].bits;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int unsigned BANKS = tiles(DEPTH, MACRO_WORDS);
  localparam int unsigned COLUMNS = tiles(WIDTH, MACRO_BITS);
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_BITS;

  logic [MACRO_ADDR_W-1:0] a_word;
  logic [MACRO_ADDR_W-1:0] b_word;
  logic [      BANK_W-1:0] a_bank;
  logic [      BANK_W-1:0] b_bank;
  logic [    PADDED_W-1:0] a_padded_wdata;
  logic [    PADDED_W-1:0] a_padded_wmask;
  logic [    PADDED_W-1:0] b_padded_wdata;
  logic [    PADDED_W-1:0] b_padded_wmask;
  logic [    PADDED_W-1:0] a_bank_rdata   [2**BANK_W];
  logic [    PADDED_W-1:0] b_bank_rdata   [2**BANK_W];

  assign a_word         = MACRO_ADDR_W'(a_addr);
  assign b_word         = MACRO_ADDR_W'(b_addr);
  assign a_padded_wdata = PADDED_W'(a_wdata);
  assign a_padded_wmask = PADDED_W'(a_wmask);
  assign b_padded_wdata = PADDED_W'(b_wdata);
  assign b_padded_wmask = PADDED_W'(b_wmask);

  // Place the banks
  for (genvar bank = 0; bank < 2 ** BANK_W; bank++) begin : g_bank
    if (bank < BANKS) begin : g_macros
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        wr_sram_2p_tile #(
            .MACRO(MACRO)
        ) u_tile (
            .clk     (clk),
            .a_enable(a_en && (a_bank == BANK_W'(bank))),
            .a_write (a_we),
            .a_addr  (a_word),
            .a_wdata (a_padded_wdata[c*MACRO_BITS+:MACRO_BITS]),
            .a_wmask (a_padded_wmask[c*MACRO_BITS+:MACRO_BITS]),
            .a_rdata (a_bank_rdata[bank][c*MACRO_BITS+:MACRO_BITS]),
            .b_enable(b_en && (b_bank == BANK_W'(bank))),
            .b_write (b_we),
            .b_addr  (b_word),
            .b_wdata (b_padded_wdata[c*MACRO_BITS+:MACRO_BITS]),
            .b_wmask (b_padded_wmask[c*MACRO_BITS+:MACRO_BITS]),
            .b_rdata (b_bank_rdata[bank][c*MACRO_BITS+:MACRO_BITS])
        );
      end
    end else begin : g_empty
      assign a_bank_rdata[bank] = '0;
      assign b_bank_rdata[bank] = '0;
    end
  end

  // Select the bank that each port read, one cycle after the read
  if (BANKS > 1) begin : g_banks
    logic [BANK_W-1:0] a_read_bank;
    logic [BANK_W-1:0] b_read_bank;

    assign a_bank = BANK_W'(a_addr >> MACRO_ADDR_W);
    assign b_bank = BANK_W'(b_addr >> MACRO_ADDR_W);

    always_ff @(posedge clk) begin
      if (a_en && !a_we) begin
        a_read_bank <= a_bank;
      end
      if (b_en && !b_we) begin
        b_read_bank <= b_bank;
      end
    end

    assign a_rdata = a_bank_rdata[a_read_bank][WIDTH-1:0];
    assign b_rdata = b_bank_rdata[b_read_bank][WIDTH-1:0];
  end else begin : g_one_bank
    assign a_bank  = '0;
    assign b_bank  = '0;
    assign a_rdata = a_bank_rdata[0][WIDTH-1:0];
    assign b_rdata = b_bank_rdata[0][WIDTH-1:0];
  end

endmodule

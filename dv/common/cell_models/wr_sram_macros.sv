// SRAM macro models

// Give each model the name and ports of one macro, so that a build with WR_TECH_CELLS simulates
`define WR_SRAM_1P_MODEL(NAME, SIZE_WORDS, SIZE_BITS) \
  module NAME ( \
      input logic A_CLK, \
      input logic A_MEN, \
      input logic A_WEN, \
      input logic A_REN, \
      input logic [$clog2(SIZE_WORDS)-1:0] A_ADDR, \
      input logic [SIZE_BITS-1:0] A_DIN, \
      input logic [SIZE_BITS-1:0] A_BM, \
      input logic A_DLY, \
      output logic [SIZE_BITS-1:0] A_DOUT, \
      input logic A_BIST_CLK, \
      input logic A_BIST_EN, \
      input logic A_BIST_MEN, \
      input logic A_BIST_WEN, \
      input logic A_BIST_REN, \
      input logic [$clog2(SIZE_WORDS)-1:0] A_BIST_ADDR, \
      input logic [SIZE_BITS-1:0] A_BIST_DIN, \
      input logic [SIZE_BITS-1:0] A_BIST_BM \
  ); \
    wr_sram_1p_model #( \
        .WORDS(SIZE_WORDS), \
        .BITS (SIZE_BITS) \
    ) u_model ( \
        .A_CLK      (A_CLK), \
        .A_MEN      (A_MEN), \
        .A_WEN      (A_WEN), \
        .A_REN      (A_REN), \
        .A_ADDR     (A_ADDR), \
        .A_DIN      (A_DIN), \
        .A_BM       (A_BM), \
        .A_DLY      (A_DLY), \
        .A_DOUT     (A_DOUT), \
        .A_BIST_CLK (A_BIST_CLK), \
        .A_BIST_EN  (A_BIST_EN), \
        .A_BIST_MEN (A_BIST_MEN), \
        .A_BIST_WEN (A_BIST_WEN), \
        .A_BIST_REN (A_BIST_REN), \
        .A_BIST_ADDR(A_BIST_ADDR), \
        .A_BIST_DIN (A_BIST_DIN), \
        .A_BIST_BM  (A_BIST_BM) \
    ); \
  endmodule

`WR_SRAM_1P_MODEL(RM_IHPSG13_1P_64x64_c2_bm_bist, 64, 64)
`WR_SRAM_1P_MODEL(RM_IHPSG13_1P_256x8_c3_bm_bist, 256, 8)
`WR_SRAM_1P_MODEL(RM_IHPSG13_1P_256x16_c2_bm_bist, 256, 16)
`WR_SRAM_1P_MODEL(RM_IHPSG13_1P_256x32_c2_bm_bist, 256, 32)
`WR_SRAM_1P_MODEL(RM_IHPSG13_1P_256x48_c2_bm_bist, 256, 48)
`WR_SRAM_1P_MODEL(RM_IHPSG13_1P_256x64_c2_bm_bist, 256, 64)
`WR_SRAM_1P_MODEL(RM_IHPSG13_1P_512x8_c3_bm_bist, 512, 8)
`WR_SRAM_1P_MODEL(RM_IHPSG13_1P_512x16_c2_bm_bist, 512, 16)
`WR_SRAM_1P_MODEL(RM_IHPSG13_1P_512x32_c2_bm_bist, 512, 32)
`WR_SRAM_1P_MODEL(RM_IHPSG13_1P_512x64_c2_bm_bist, 512, 64)
`WR_SRAM_1P_MODEL(RM_IHPSG13_1P_1024x8_c2_bm_bist, 1024, 8)
`WR_SRAM_1P_MODEL(RM_IHPSG13_1P_1024x16_c2_bm_bist, 1024, 16)
`WR_SRAM_1P_MODEL(RM_IHPSG13_1P_1024x32_c2_bm_bist, 1024, 32)
`WR_SRAM_1P_MODEL(RM_IHPSG13_1P_1024x64_c2_bm_bist, 1024, 64)
`WR_SRAM_1P_MODEL(RM_IHPSG13_1P_2048x64_c2_bm_bist, 2048, 64)
`WR_SRAM_1P_MODEL(RM_IHPSG13_1P_4096x8_c3_bm_bist, 4096, 8)
`WR_SRAM_1P_MODEL(RM_IHPSG13_1P_4096x16_c3_bm_bist, 4096, 16)

`define WR_SRAM_2P_MODEL(NAME, SIZE_WORDS, SIZE_BITS) \
  module NAME ( \
      input logic A_CLK, \
      input logic A_MEN, \
      input logic A_WEN, \
      input logic A_REN, \
      input logic [$clog2(SIZE_WORDS)-1:0] A_ADDR, \
      input logic [SIZE_BITS-1:0] A_DIN, \
      input logic [SIZE_BITS-1:0] A_BM, \
      input logic A_DLY, \
      output logic [SIZE_BITS-1:0] A_DOUT, \
      input logic A_BIST_CLK, \
      input logic A_BIST_EN, \
      input logic A_BIST_MEN, \
      input logic A_BIST_WEN, \
      input logic A_BIST_REN, \
      input logic [$clog2(SIZE_WORDS)-1:0] A_BIST_ADDR, \
      input logic [SIZE_BITS-1:0] A_BIST_DIN, \
      input logic [SIZE_BITS-1:0] A_BIST_BM, \
      input logic B_CLK, \
      input logic B_MEN, \
      input logic B_WEN, \
      input logic B_REN, \
      input logic [$clog2(SIZE_WORDS)-1:0] B_ADDR, \
      input logic [SIZE_BITS-1:0] B_DIN, \
      input logic [SIZE_BITS-1:0] B_BM, \
      input logic B_DLY, \
      output logic [SIZE_BITS-1:0] B_DOUT, \
      input logic B_BIST_CLK, \
      input logic B_BIST_EN, \
      input logic B_BIST_MEN, \
      input logic B_BIST_WEN, \
      input logic B_BIST_REN, \
      input logic [$clog2(SIZE_WORDS)-1:0] B_BIST_ADDR, \
      input logic [SIZE_BITS-1:0] B_BIST_DIN, \
      input logic [SIZE_BITS-1:0] B_BIST_BM \
  ); \
    wr_sram_2p_model #( \
        .WORDS(SIZE_WORDS), \
        .BITS (SIZE_BITS) \
    ) u_model ( \
        .A_CLK      (A_CLK), \
        .A_MEN      (A_MEN), \
        .A_WEN      (A_WEN), \
        .A_REN      (A_REN), \
        .A_ADDR     (A_ADDR), \
        .A_DIN      (A_DIN), \
        .A_BM       (A_BM), \
        .A_DLY      (A_DLY), \
        .A_DOUT     (A_DOUT), \
        .A_BIST_CLK (A_BIST_CLK), \
        .A_BIST_EN  (A_BIST_EN), \
        .A_BIST_MEN (A_BIST_MEN), \
        .A_BIST_WEN (A_BIST_WEN), \
        .A_BIST_REN (A_BIST_REN), \
        .A_BIST_ADDR(A_BIST_ADDR), \
        .A_BIST_DIN (A_BIST_DIN), \
        .A_BIST_BM  (A_BIST_BM), \
        .B_CLK      (B_CLK), \
        .B_MEN      (B_MEN), \
        .B_WEN      (B_WEN), \
        .B_REN      (B_REN), \
        .B_ADDR     (B_ADDR), \
        .B_DIN      (B_DIN), \
        .B_BM       (B_BM), \
        .B_DLY      (B_DLY), \
        .B_DOUT     (B_DOUT), \
        .B_BIST_CLK (B_BIST_CLK), \
        .B_BIST_EN  (B_BIST_EN), \
        .B_BIST_MEN (B_BIST_MEN), \
        .B_BIST_WEN (B_BIST_WEN), \
        .B_BIST_REN (B_BIST_REN), \
        .B_BIST_ADDR(B_BIST_ADDR), \
        .B_BIST_DIN (B_BIST_DIN), \
        .B_BIST_BM  (B_BIST_BM) \
    ); \
  endmodule

`WR_SRAM_2P_MODEL(RM_IHPSG13_2P_256x8_c2_bm_bist, 256, 8)
`WR_SRAM_2P_MODEL(RM_IHPSG13_2P_256x16_c2_bm_bist, 256, 16)
`WR_SRAM_2P_MODEL(RM_IHPSG13_2P_256x32_c2_bm_bist, 256, 32)
`WR_SRAM_2P_MODEL(RM_IHPSG13_2P_512x8_c2_bm_bist, 512, 8)
`WR_SRAM_2P_MODEL(RM_IHPSG13_2P_512x16_c2_bm_bist, 512, 16)
`WR_SRAM_2P_MODEL(RM_IHPSG13_2P_512x32_c2_bm_bist, 512, 32)
`WR_SRAM_2P_MODEL(RM_IHPSG13_2P_1024x16_c2_bm_bist, 1024, 16)
`WR_SRAM_2P_MODEL(RM_IHPSG13_2P_1024x32_c2_bm_bist, 1024, 32)

`undef WR_SRAM_1P_MODEL
`undef WR_SRAM_2P_MODEL

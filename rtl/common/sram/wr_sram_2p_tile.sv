// One dual-port SRAM macro

module wr_sram_2p_tile
  import wr_sram_pkg::*;
#(
    parameter int unsigned MACRO = 0,
    parameter int unsigned WORDS = DP_LIST[MACRO].words,
    parameter int unsigned BITS = DP_LIST[MACRO].bits,
    parameter int unsigned ADDR_W = $clog2(WORDS)
) (
    input logic clk,

    // Port A
    input  logic              a_enable,
    input  logic              a_write,
    input  logic [ADDR_W-1:0] a_addr,
    input  logic [  BITS-1:0] a_wdata,
    input  logic [  BITS-1:0] a_wmask,
    output logic [  BITS-1:0] a_rdata,

    // Port B
    input  logic              b_enable,
    input  logic              b_write,
    input  logic [ADDR_W-1:0] b_addr,
    input  logic [  BITS-1:0] b_wdata,
    input  logic [  BITS-1:0] b_wmask,
    output logic [  BITS-1:0] b_rdata
);

  // Connect a macro with its test ports parked and its delay settings tied high, as the kit requires
  `define WR_DP_MACRO(NAME) \
  NAME u_macro ( \
      .A_CLK      (clk), \
      .A_MEN      (a_enable), \
      .A_WEN      (a_write), \
      .A_REN      (!a_write), \
      .A_ADDR     (a_addr), \
      .A_DIN      (a_wdata), \
      .A_BM       (a_wmask), \
      .A_DLY      (1'b1), \
      .A_DOUT     (a_rdata), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR('0), \
      .A_BIST_DIN ('0), \
      .A_BIST_BM  ('0), \
      .B_CLK      (clk), \
      .B_MEN      (b_enable), \
      .B_WEN      (b_write), \
      .B_REN      (!b_write), \
      .B_ADDR     (b_addr), \
      .B_DIN      (b_wdata), \
      .B_BM       (b_wmask), \
      .B_DLY      (1'b1), \
      .B_DOUT     (b_rdata), \
      .B_BIST_CLK (1'b0), \
      .B_BIST_EN  (1'b0), \
      .B_BIST_MEN (1'b0), \
      .B_BIST_WEN (1'b0), \
      .B_BIST_REN (1'b0), \
      .B_BIST_ADDR('0), \
      .B_BIST_DIN ('0), \
      .B_BIST_BM  ('0) \
  );

  case (MACRO)
    0: begin : g_256x8
      `WR_DP_MACRO(RM_IHPSG13_2P_256x8_c2_bm_bist)
    end
    1: begin : g_256x16
      `WR_DP_MACRO(RM_IHPSG13_2P_256x16_c2_bm_bist)
    end
    2: begin : g_256x32
      `WR_DP_MACRO(RM_IHPSG13_2P_256x32_c2_bm_bist)
    end
    3: begin : g_512x8
      `WR_DP_MACRO(RM_IHPSG13_2P_512x8_c2_bm_bist)
    end
    4: begin : g_512x16
      `WR_DP_MACRO(RM_IHPSG13_2P_512x16_c2_bm_bist)
    end
    5: begin : g_512x32
      `WR_DP_MACRO(RM_IHPSG13_2P_512x32_c2_bm_bist)
    end
    6: begin : g_1024x16
      `WR_DP_MACRO(RM_IHPSG13_2P_1024x16_c2_bm_bist)
    end
    7: begin : g_1024x32
      `WR_DP_MACRO(RM_IHPSG13_2P_1024x32_c2_bm_bist)
    end
  endcase

  `undef WR_DP_MACRO

endmodule

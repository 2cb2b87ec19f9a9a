// One single-port SRAM macro

module wr_sram_1p_tile
  import wr_sram_pkg::*;
#(
    parameter int unsigned MACRO = 0,
    parameter int unsigned WORDS = SP_LIST[MACRO].words,
    parameter int unsigned BITS = SP_LIST[MACRO].bits,
    parameter int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [  BITS-1:0] wdata,
    input  logic [  BITS-1:0] wmask,
    output logic [  BITS-1:0] rdata
);

  // Connect a macro with its test port parked and its delay setting tied high, as the kit requires
  `define WR_SP_MACRO(NAME) \
  NAME u_macro ( \
      .A_CLK      (clk), \
      .A_MEN      (enable), \
      .A_WEN      (write), \
      .A_REN      (!write), \
      .A_ADDR     (addr), \
      .A_DIN      (wdata), \
      .A_BM       (wmask), \
      .A_DLY      (1'b1), \
      .A_DOUT     (rdata), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR('0), \
      .A_BIST_DIN ('0), \
      .A_BIST_BM  ('0) \
  );

  case (MACRO)
    0: begin : g_64x64
      `WR_SP_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist)
    end
    1: begin : g_256x8
      `WR_SP_MACRO(RM_IHPSG13_1P_256x8_c3_bm_bist)
    end
    2: begin : g_256x16
      `WR_SP_MACRO(RM_IHPSG13_1P_256x16_c2_bm_bist)
    end
    3: begin : g_256x32
      `WR_SP_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
    end
    4: begin : g_256x48
      `WR_SP_MACRO(RM_IHPSG13_1P_256x48_c2_bm_bist)
    end
    5: begin : g_256x64
      `WR_SP_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
    end
    6: begin : g_512x8
      `WR_SP_MACRO(RM_IHPSG13_1P_512x8_c3_bm_bist)
    end
    7: begin : g_512x16
      `WR_SP_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist)
    end
    8: begin : g_512x32
      `WR_SP_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
    end
    9: begin : g_512x64
      `WR_SP_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist)
    end
    10: begin : g_1024x8
      `WR_SP_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist)
    end
    11: begin : g_1024x16
      `WR_SP_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
    end
    12: begin : g_1024x32
      `WR_SP_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
    end
    13: begin : g_1024x64
      `WR_SP_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
    end
    14: begin : g_2048x64
      `WR_SP_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist)
    end
    15: begin : g_4096x8
      `WR_SP_MACRO(RM_IHPSG13_1P_4096x8_c3_bm_bist)
    end
    16: begin : g_4096x16
      `WR_SP_MACRO(RM_IHPSG13_1P_4096x16_c3_bm_bist)
    end
  endcase

  `undef WR_SP_MACRO

endmodule

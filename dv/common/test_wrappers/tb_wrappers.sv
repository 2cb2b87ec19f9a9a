// Testbench top of the shared wrappers

module tb_wrappers #(
    parameter int unsigned FIFO_WIDTH = 16,
    parameter int unsigned FIFO_DEPTH = 5,
    parameter int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1),
    parameter int unsigned SP_WIDTH = 20,
    parameter int unsigned SP_DEPTH = 1100,
    parameter int unsigned SP_ADDR_W = $clog2(SP_DEPTH),
    parameter int unsigned SMALL_WIDTH = 8,
    parameter int unsigned SMALL_DEPTH = 64,
    parameter int unsigned SMALL_ADDR_W = $clog2(SMALL_DEPTH),
    parameter int unsigned DP_WIDTH = 33,
    parameter int unsigned DP_DEPTH = 1100,
    parameter int unsigned DP_ADDR_W = $clog2(DP_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // FIFO
    input  logic                    fifo_in_valid,
    output logic                    fifo_in_ready,
    input  logic [  FIFO_WIDTH-1:0] fifo_in_data,
    output logic                    fifo_out_valid,
    input  logic                    fifo_out_ready,
    output logic [  FIFO_WIDTH-1:0] fifo_out_data,
    output logic [FIFO_COUNT_W-1:0] fifo_count,

    // Single-port RAM above the flop limit
    input  logic                 sp_en,
    input  logic                 sp_we,
    input  logic [SP_ADDR_W-1:0] sp_addr,
    input  logic [ SP_WIDTH-1:0] sp_wdata,
    input  logic [ SP_WIDTH-1:0] sp_wmask,
    output logic [ SP_WIDTH-1:0] sp_rdata,

    // Single-port RAM within the flop limit
    input  logic                    small_en,
    input  logic                    small_we,
    input  logic [SMALL_ADDR_W-1:0] small_addr,
    input  logic [ SMALL_WIDTH-1:0] small_wdata,
    input  logic [ SMALL_WIDTH-1:0] small_wmask,
    output logic [ SMALL_WIDTH-1:0] small_rdata,

    // Dual-port RAM
    input  logic                 dp_a_en,
    input  logic                 dp_a_we,
    input  logic [DP_ADDR_W-1:0] dp_a_addr,
    input  logic [ DP_WIDTH-1:0] dp_a_wdata,
    input  logic [ DP_WIDTH-1:0] dp_a_wmask,
    output logic [ DP_WIDTH-1:0] dp_a_rdata,
    input  logic                 dp_b_en,
    input  logic                 dp_b_we,
    input  logic [DP_ADDR_W-1:0] dp_b_addr,
    input  logic [ DP_WIDTH-1:0] dp_b_wdata,
    input  logic [ DP_WIDTH-1:0] dp_b_wmask,
    output logic [ DP_WIDTH-1:0] dp_b_rdata
);

  wr_fifo #(
      .WIDTH(FIFO_WIDTH),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  wr_ram_1p #(
      .WIDTH(SP_WIDTH),
      .DEPTH(SP_DEPTH)
  ) u_sp_ram (
      .clk  (clk),
      .en   (sp_en),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .wmask(sp_wmask),
      .rdata(sp_rdata)
  );

  wr_ram_1p #(
      .WIDTH(SMALL_WIDTH),
      .DEPTH(SMALL_DEPTH)
  ) u_small_ram (
      .clk  (clk),
      .en   (small_en),
      .we   (small_we),
      .addr (small_addr),
      .wdata(small_wdata),
      .wmask(small_wmask),
      .rdata(small_rdata)
  );

  wr_ram_2p #(
      .WIDTH(DP_WIDTH),
      .DEPTH(DP_DEPTH)
  ) u_dp_ram (
      .clk    (clk),
      .a_en   (dp_a_en),
      .a_we   (dp_a_we),
      .a_addr (dp_a_addr),
      .a_wdata(dp_a_wdata),
      .a_wmask(dp_a_wmask),
      .a_rdata(dp_a_rdata),
      .b_en   (dp_b_en),
      .b_we   (dp_b_we),
      .b_addr (dp_b_addr),
      .b_wdata(dp_b_wdata),
      .b_wmask(dp_b_wmask),
      .b_rdata(dp_b_rdata)
  );

endmodule

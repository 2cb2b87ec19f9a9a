// Timing search sample energy

module wr_tsrch_energy
  import wr_pkg::*;
#(
    parameter int unsigned ENERGY_SHIFT  = 6,
    parameter int unsigned LANE_ENERGY_W = 26,
    parameter int unsigned ENERGY_W      = LANE_ENERGY_W + 1,
    parameter int unsigned DIFFERENCE_W  = LANE_ENERGY_W + 1,
    parameter int unsigned CROSS_W       = 2 * TAP_W + 1 - ENERGY_SHIFT
) (
    input  logic                                              clk,
    input  logic signed [                        TAP_W-1:0] lane0_i,
    input  logic signed [                        TAP_W-1:0] lane0_q,
    input  logic signed [                        TAP_W-1:0] lane1_i,
    input  logic signed [                        TAP_W-1:0] lane1_q,
    input  logic        [                        LANES-1:0] take,
    input  logic        [LANES-1:0][LANE_SHIFT_W-1:0]       shift,
    output logic        [                     ENERGY_W-1:0] energy,
    output logic signed [                 DIFFERENCE_W-1:0] difference,
    output logic signed [                      CROSS_W-1:0] cross_i,
    output logic signed [                      CROSS_W-1:0] cross_q
);

  localparam int unsigned SQUARE_W = 2 * TAP_W;
  localparam int unsigned CROSS_SUM_W = SQUARE_W + 1;
  localparam int unsigned CROSS_ROUND = 1 << (ENERGY_SHIFT - 1);

  logic signed [     SQUARE_W-1:0] square_i;
  logic signed [     SQUARE_W-1:0] square_q;
  logic signed [     SQUARE_W-1:0] lane1_square_i;
  logic signed [     SQUARE_W-1:0] lane1_square_q;
  logic signed [     SQUARE_W-1:0] cross_ii;
  logic signed [     SQUARE_W-1:0] cross_qq;
  logic signed [     SQUARE_W-1:0] cross_qi;
  logic signed [     SQUARE_W-1:0] cross_iq;
  // verilator lint_off UNUSEDSIGNAL
  // Squares are never negative and the cross sums are shifted down, so their low and sign bits drop.
  logic        [       SQUARE_W:0] power;
  logic        [       SQUARE_W:0] lane1_power;
  logic signed [  CROSS_SUM_W-1:0] cross_sum_i;
  logic signed [  CROSS_SUM_W-1:0] cross_sum_q;
  // verilator lint_on UNUSEDSIGNAL
  logic        [LANE_ENERGY_W-1:0] lane0_energy;
  logic        [LANE_ENERGY_W-1:0] lane1_energy;
  logic        [LANE_ENERGY_W-1:0] lane0_weighted;
  logic        [LANE_ENERGY_W-1:0] lane1_weighted;

  // Square each lane (two cycles)
  wr_mult #(
      .A_W(TAP_W),
      .B_W(TAP_W)
  ) u_square_i (
      .clk    (clk),
      .a      (lane0_i),
      .b      (lane0_i),
      .product(square_i)
  );

  wr_mult #(
      .A_W(TAP_W),
      .B_W(TAP_W)
  ) u_square_q (
      .clk    (clk),
      .a      (lane0_q),
      .b      (lane0_q),
      .product(square_q)
  );

  wr_mult #(
      .A_W(TAP_W),
      .B_W(TAP_W)
  ) u_lane1_square_i (
      .clk    (clk),
      .a      (lane1_i),
      .b      (lane1_i),
      .product(lane1_square_i)
  );

  wr_mult #(
      .A_W(TAP_W),
      .B_W(TAP_W)
  ) u_lane1_square_q (
      .clk    (clk),
      .a      (lane1_q),
      .b      (lane1_q),
      .product(lane1_square_q)
  );

  // Multiply lane 0 by lane 1's conjugate (two cycles)
  wr_mult #(
      .A_W(TAP_W),
      .B_W(TAP_W)
  ) u_cross_ii (
      .clk    (clk),
      .a      (lane0_i),
      .b      (lane1_i),
      .product(cross_ii)
  );

  wr_mult #(
      .A_W(TAP_W),
      .B_W(TAP_W)
  ) u_cross_qq (
      .clk    (clk),
      .a      (lane0_q),
      .b      (lane1_q),
      .product(cross_qq)
  );

  wr_mult #(
      .A_W(TAP_W),
      .B_W(TAP_W)
  ) u_cross_qi (
      .clk    (clk),
      .a      (lane0_q),
      .b      (lane1_i),
      .product(cross_qi)
  );

  wr_mult #(
      .A_W(TAP_W),
      .B_W(TAP_W)
  ) u_cross_iq (
      .clk    (clk),
      .a      (lane0_i),
      .b      (lane1_q),
      .product(cross_iq)
  );

  // Form each lane's energy
  assign power = {1'b0, square_i} + {1'b0, square_q};
  assign lane1_power = {1'b0, lane1_square_i} + {1'b0, lane1_square_q};
  assign lane0_energy = LANE_ENERGY_W'(power >> ENERGY_SHIFT);
  assign lane1_energy = LANE_ENERGY_W'(lane1_power >> ENERGY_SHIFT);

  // Scale each lane by its floor relative to the lower one
  assign lane0_weighted = take[0] ? lane0_energy >> shift[0] : '0;
  assign lane1_weighted = take[1] ? lane1_energy >> shift[1] : '0;
  assign energy = ENERGY_W'(lane0_weighted) + ENERGY_W'(lane1_weighted);
  assign difference = $signed({1'b0, lane0_weighted}) - $signed({1'b0, lane1_weighted});

  // Round the cross product to the energies' scale, halves up
  assign cross_sum_i = CROSS_SUM_W'(cross_ii) + CROSS_SUM_W'(cross_qq) + CROSS_SUM_W'(CROSS_ROUND);
  assign cross_sum_q = CROSS_SUM_W'(cross_qi) - CROSS_SUM_W'(cross_iq) + CROSS_SUM_W'(CROSS_ROUND);
  assign cross_i = (take == '1) ? CROSS_W'(cross_sum_i >>> ENERGY_SHIFT) : '0;
  assign cross_q = (take == '1) ? CROSS_W'(cross_sum_q >>> ENERGY_SHIFT) : '0;

endmodule

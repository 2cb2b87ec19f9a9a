// Dual-port RAM access checker

module wr_ram_2p_checker #(
    parameter int unsigned ADDR_W = 10
) (
    input logic              clk,
    input logic              a_en,
    input logic              a_we,
    input logic [ADDR_W-1:0] a_addr,
    input logic              b_en,
    input logic              b_we,
    input logic [ADDR_W-1:0] b_addr
);

  // Skip the first cycles after power-up, because the wrapper has no reset and the enables
  // are known only once the reset of the unit around it has taken effect
  localparam int unsigned SETTLE_CYCLES = 4;

  int unsigned cycles = 0;

  always_ff @(posedge clk) begin
    if (cycles < SETTLE_CYCLES) begin
      cycles <= cycles + 1;
    end
  end

  // Refuse a word that one port writes while the other reads or writes it, because the macros leave it undefined
  a_no_collision :
  assert property (@(posedge clk) disable iff (cycles < SETTLE_CYCLES)
      a_en && b_en && (a_we || b_we) |-> a_addr != b_addr)
  else $error("%m: both ports access word %0d and one writes it", a_addr);

endmodule

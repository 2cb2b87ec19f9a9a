// Dual-port SRAM macro model

module wr_sram_2p_model #(
    parameter int unsigned WORDS  = 256,
    parameter int unsigned BITS   = 32,
    parameter int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              A_CLK,
    input  logic              A_MEN,
    input  logic              A_WEN,
    input  logic              A_REN,
    input  logic [ADDR_W-1:0] A_ADDR,
    input  logic [  BITS-1:0] A_DIN,
    input  logic [  BITS-1:0] A_BM,
    input  logic              A_DLY,
    output logic [  BITS-1:0] A_DOUT,
    input  logic              A_BIST_CLK,
    input  logic              A_BIST_EN,
    input  logic              A_BIST_MEN,
    input  logic              A_BIST_WEN,
    input  logic              A_BIST_REN,
    input  logic [ADDR_W-1:0] A_BIST_ADDR,
    input  logic [  BITS-1:0] A_BIST_DIN,
    input  logic [  BITS-1:0] A_BIST_BM,
    input  logic              B_CLK,
    input  logic              B_MEN,
    input  logic              B_WEN,
    input  logic              B_REN,
    input  logic [ADDR_W-1:0] B_ADDR,
    input  logic [  BITS-1:0] B_DIN,
    input  logic [  BITS-1:0] B_BM,
    input  logic              B_DLY,
    output logic [  BITS-1:0] B_DOUT,
    input  logic              B_BIST_CLK,
    input  logic              B_BIST_EN,
    input  logic              B_BIST_MEN,
    input  logic              B_BIST_WEN,
    input  logic              B_BIST_REN,
    input  logic [ADDR_W-1:0] B_BIST_ADDR,
    input  logic [  BITS-1:0] B_BIST_DIN,
    input  logic [  BITS-1:0] B_BIST_BM
);

  logic [BITS-1:0] memory[WORDS];
  logic [BITS-1:0] a_merged;
  logic [BITS-1:0] b_merged;

  assign a_merged = (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
  assign b_merged = (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);

  // Run both ports on the clock of port A, as the wrappers tie both clocks to one
  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= a_merged;
    end
    if (B_MEN && B_WEN) begin
      memory[B_ADDR] <= b_merged;
    end
    if (A_MEN && A_REN) begin
      A_DOUT <= A_WEN ? a_merged : memory[A_ADDR];
    end
    if (B_MEN && B_REN) begin
      B_DOUT <= B_WEN ? b_merged : memory[B_ADDR];
    end
  end

  // Check the ties and accesses that the wrappers promise
  a_test_ports_parked :
  assert property (@(posedge A_CLK) !A_BIST_EN && !A_BIST_MEN && !B_BIST_EN && !B_BIST_MEN)
  else $error("%m: test port in use");

  a_delay_tied :
  assert property (@(posedge A_CLK) A_DLY && B_DLY)
  else $error("%m: delay setting not tied high");

  a_access_known :
  assert property (@(posedge A_CLK) (A_MEN |-> !$isunknown(
      {A_WEN, A_REN, A_ADDR}
  )) and(B_MEN |-> !$isunknown(
      {B_WEN, B_REN, B_ADDR}
  )))
  else $error("%m: unknown control or address");

  a_address_range :
  assert property (@(posedge A_CLK)
      (A_MEN |-> 32'(A_ADDR) < WORDS) and (B_MEN |-> 32'(B_ADDR) < WORDS))
  else $error("%m: access past the end");

  // Skip the collision check in the first cycles after power-up, as the checker of the RAM wrapper does,
  // because the enables and addresses are known only once the reset of the unit around it has taken effect
  localparam int unsigned SETTLE_CYCLES = 4;

  int unsigned cycles = 0;

  always_ff @(posedge A_CLK) begin
    if (cycles < SETTLE_CYCLES) begin
      cycles <= cycles + 1;
    end
  end

  a_no_collision :
  assert property (@(posedge A_CLK) disable iff (cycles < SETTLE_CYCLES)
      A_MEN && B_MEN && (A_WEN || B_WEN) |-> A_ADDR != B_ADDR)
  else $error("%m: both ports on word %0d with a write", A_ADDR);

endmodule

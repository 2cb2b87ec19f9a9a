// Single-port SRAM macro model

module wr_sram_1p_model #(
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
    input  logic [  BITS-1:0] A_BIST_BM
);

  logic [BITS-1:0] memory [WORDS];
  logic [BITS-1:0] merged;

  assign merged = (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);

  // Write under the bit mask; read, or pass the written word through; hold the output otherwise
  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= merged;
    end
    if (A_MEN && A_REN) begin
      A_DOUT <= A_WEN ? merged : memory[A_ADDR];
    end
  end

  // Check the ties and accesses that the wrappers promise
  a_test_port_parked :
  assert property (@(posedge A_CLK) !A_BIST_EN && !A_BIST_MEN)
  else $error("%m: test port in use");

  a_delay_tied :
  assert property (@(posedge A_CLK) A_DLY)
  else $error("%m: delay setting not tied high");

  a_access_known :
  assert property (@(posedge A_CLK) A_MEN |-> !$isunknown({A_WEN, A_REN, A_ADDR}))
  else $error("%m: unknown control or address");

  a_address_range :
  assert property (@(posedge A_CLK) A_MEN |-> 32'(A_ADDR) < WORDS)
  else $error("%m: access to word %0d past the end", A_ADDR);

endmodule

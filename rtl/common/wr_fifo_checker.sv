// FIFO invariants

module wr_fifo_checker #(
    parameter int unsigned DEPTH   = 8,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic               in_ready,
    input logic               out_valid,
    input logic [COUNT_W-1:0] count
);

  // Refuse writes when full and reads when empty
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < COUNT_W'(DEPTH))
  else $error("%m: push while full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0)
  else $error("%m: pop while empty");

  // Keep the count in range and in step with the handshakes
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("%m: count %0d above depth", count);

  logic [COUNT_W-1:0] next_count;
  logic               counting;

  // Predict the next count from this cycle's handshakes
  always_ff @(posedge clk) begin
    next_count <= count + COUNT_W'(push) - COUNT_W'(pop);
    counting   <= rst_n;
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) counting |-> count == next_count)
  else $error("%m: count out of step with push and pop");

  // Match the flags to the count
  a_ready_flag :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count < COUNT_W'(DEPTH)))
  else $error("%m: in_ready disagrees with count");

  a_valid_flag :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0))
  else $error("%m: out_valid disagrees with count");

endmodule

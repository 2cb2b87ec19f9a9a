// Register block assertions

module wr_regs_checker
  import wr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic status_req,
    input logic status_valid,
    input logic irq_events,
    input logic b_lost,
    input logic b_lost_enabled,
    input logic overflow_event_b,
    input logic b_overflow_enabled,
    input logic [3:0] power_log2,
    input logic node_request,
    input logic node_done,
    input logic load_locked,
    input logic commit_valid,
    input logic commit_ready,
    input logic commit_wait
);

  int unsigned wait_count;

  // Count the wait states of the access in progress
  // A COMMIT write that waits on commit_ready is not counted, because wr_ctx sets and checks that bound.
  always_ff @(posedge clk) begin
    if (!rst_n || !(psel && penable) || pready) begin
      wait_count <= 0;
    end else if (!commit_wait) begin
      wait_count <= wait_count + 1;
    end
  end

  // Never run a power block shorter than 1,024 samples
  a_power_log2_min :
  assert property (@(posedge clk) disable iff (!rst_n) power_log2 >= 4'd10)
  else $error("%m: POWER_LOG2 %0d below 10", power_log2);

  // Accept nothing in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else $error("%m: pready in reset");

  // Answer only in the access phase
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("%m: pready outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("%m: pslverr without pready");

  // Channel status answers within the wait-state limit
  a_status_answered :
  assert property (@(posedge clk) disable iff (!rst_n) status_req |-> ##[0:4] status_valid)
  else $error("%m: channel status not answered within four cycles");

  // Every access ends within six wait states
  a_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) wait_count <= 6)
  else $error("%m: access took more than six wait states");

  // Hold a node memory access until done
  a_node_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) node_request && !node_done |=> node_request)
  else $error("%m: node memory request dropped before done");

  // Issue a commit only after a cycle of commit_ready, one pulse a COMMIT write
  a_commit_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> $past(commit_ready))
  else $error("%m: commit_valid without commit_ready in the cycle before");

  a_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |=> !commit_valid)
  else $error("%m: commit_valid high for two cycles");

  c_commit_wait :
  cover property (@(posedge clk) disable iff (!rst_n) commit_wait ##1 pready);

  c_node_load_locked :
  cover property (@(posedge clk) disable iff (!rst_n) load_locked && pready);

  // Antenna B's interrupts raise irq_events
  c_b_lost_irq :
  cover property (@(posedge clk) disable iff (!rst_n) b_lost && b_lost_enabled ##2 irq_events);

  c_b_overflow_irq :
  cover property (@(posedge clk) disable iff (!rst_n)
      overflow_event_b && b_overflow_enabled ##2 irq_events);

endmodule

// Node memory assertions

module wr_node_checker
  import wr_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 update_valid,
    input logic                                 update_ready,
    input node_update_t                         update,
    input logic                                 update_enable,
    input logic                                 clear,
    input logic         [        MAX_AGE_W-1:0] max_age,
    input logic                                 request,
    input node_access_e                         kind,
    input logic                                 done,
    input node_entry_t                          read_entry,
    input logic                                 read_fresh,
    input logic                                 host_grant,
    input logic                                 update_grant,
    input logic                                 ram_enable,
    input logic                                 ram_write,
    input logic         [           NODE_W-1:0] ram_address,
    input logic         [NCO_W+NODE_TIME_W-1:0] ram_write_word,
    input logic         [     NODE_ENTRIES-1:0] entry_valid,
    input logic         [      NODE_TIME_W-1:0] age
);

  logic answer;

  assign answer = done && (kind == NODE_READ);

  // One RAM access a cycle
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_grant && update_grant))
  else $error("%m: update and host granted together");

  // Host promises
  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) request && !done |-> ##[1:4] done)
  else $error("%m: host access not done within 4 cycles");

  a_done_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> request)
  else $error("%m: done without a request");

  // Update promises
  a_update_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid && !update_ready |-> ##[1:2] update_ready)
  else $error("%m: update not taken within 2 cycles");

  a_update_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid && update_ready && update_enable |->
      ram_enable && ram_write && (ram_address == update.node) &&
      (ram_write_word == {update.frequency, update.stamp_time}))
  else $error("%m: update taken but not written");

  a_update_sets_valid :
  assert property (@(posedge clk) disable iff (!rst_n) update_grant && !clear |=> entry_valid[$past(
      update.node
  )])
  else $error("%m: update left its entry invalid");

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> entry_valid == '0)
  else $error("%m: valid bits left after clear");

  a_invalid_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !read_entry.valid |-> (read_entry == '0) && !read_fresh)
  else $error("%m: invalid entry answered with data");

  // Arbitration and entry cases
  c_update_meets_host :
  cover property (@(posedge clk) disable iff (!rst_n) update_valid && update_enable && request && !done);

  c_clear_with_access :
  cover property (@(posedge clk) disable iff (!rst_n) clear && ((request && !done) || update_valid));

  c_read_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) answer && !read_entry.valid);

  c_read_stale :
  cover property (@(posedge clk) disable iff (!rst_n)
      answer && read_entry.valid && (max_age != '0) && !read_fresh && !age[NODE_TIME_W-1]);

  c_read_future :
  cover property (@(posedge clk) disable iff (!rst_n)
      answer && read_entry.valid && (max_age != '0) && age[NODE_TIME_W-1]);

endmodule

// Channelizer assertions

module wr_chan_checker
  import wr_pkg::*;
#(
    parameter int unsigned HISTORY_ADDR_W = 9
) (
    input logic clk,
    input logic rst_n,

    // Sample stream
    input logic                samples_valid,
    input logic                samples_ready,
    input logic [SAMPLE_W-1:0] samples_i,
    input logic [SAMPLE_W-1:0] samples_q,
    input logic                samples_frame_end,
    input logic [ STAMP_W-1:0] samples_stamp,

    // Frame announcement
    input logic               done,
    input logic               bank,
    input logic [FRAME_W-1:0] frame,

    // Pass and history
    input logic                      busy,
    input logic                      pass_start,
    input logic                      frame_pending,
    input logic                      pass_reading,
    input logic [HISTORY_ADDR_W-1:0] pass_reads,
    input logic [HISTORY_ADDR_W-1:0] writes_in_pass,
    input logic                      write_enable,
    input logic                      mac_valid,
    input logic                      butterfly_write
);

  localparam int unsigned BUDGET_W = 16;

  logic [ FRAME_W-1:0] expected_frame;
  logic [BUDGET_W-1:0] busy_cycles;

  // Count frames and busy cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_frame <= '0;
      busy_cycles    <= '0;
    end else begin
      if (done) begin
        expected_frame <= expected_frame + 1'b1;
      end
      if (pass_start) begin
        busy_cycles <= '0;
      end else if (busy) begin
        busy_cycles <= busy_cycles + 1'b1;
      end
    end
  end

  // Source holds a sample until it is taken
  a_samples_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    samples_valid && !samples_ready |=> samples_valid
        && $stable(
      {samples_i, samples_q, samples_frame_end, samples_stamp}
  ));

  // Nothing is taken in reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !samples_ready);

  // One-cycle done, frames in order, bank from the frame number
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_frame_order :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> frame == expected_frame);

  a_bank :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> bank == frame[0]);

  // A frame is out within the frame budget
  a_frame_budget :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> busy_cycles < BUDGET_W'(CYCLES_PER_FRAME));

  // Writes stay behind the reads of the running pass
  a_write_behind_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_enable && pass_reading |-> writes_in_pass < pass_reads);

  a_no_write_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) frame_pending |-> !write_enable);

  // Branch sums and butterflies never share a cycle
  a_work_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(mac_valid && butterfly_write));

  a_mac_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) mac_valid |-> busy);

endmodule

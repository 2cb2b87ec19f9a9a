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
    input logic                      pass_reading_b,
    input logic [HISTORY_ADDR_W-1:0] writes_in_pass_b,
    input logic                      write_enable_b,
    input logic                      mac_valid,
    input logic                      mac_last,
    input logic                      transform_busy,

    // Output buffer and the fixed delay
    input logic       frame_end_taken,
    input logic       out_write,
    input logic       out_last,
    input logic       out_lane,
    input logic [1:0] out_bank,

    // Pairing
    input logic b_enable,
    input logic b_arrive_keep,
    input logic b_slot_taken,
    input logic b_end_pending,
    input logic b_slip,
    input logic b_lost,
    input logic b_paired
);

  localparam int unsigned BUDGET_W = 16;
  localparam int unsigned CYCLE_W = 32;
  localparam int unsigned END_SLOTS = 8;

  logic [ FRAME_W-1:0] expected_frame;
  logic [BUDGET_W-1:0] busy_cycles;
  logic [ CYCLE_W-1:0] cycle;
  logic [ CYCLE_W-1:0] end_cycle      [END_SLOTS];
  logic [ FRAME_W-1:0] ends_seen;
  logic [ FRAME_W-1:0] frames_written;
  logic [         1:0] announced;
  logic [         1:0] last_bank;
  logic [         1:0] previous_bank;
  logic                was_lost;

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

  // Note each frame end and each frame whose B words are written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle          <= '0;
      ends_seen      <= '0;
      frames_written <= '0;
      announced      <= '0;
      was_lost       <= 1'b0;
    end else begin
      cycle <= cycle + 1'b1;
      if (frame_end_taken) begin
        end_cycle[ends_seen[2:0]] <= cycle;
        ends_seen                 <= ends_seen + 1'b1;
      end
      if (out_last && out_lane) begin
        frames_written <= frames_written + 1'b1;
      end
      if (done) begin
        previous_bank <= last_bank;
        last_bank     <= frame[1:0];
        if (announced != 2'd2) begin
          announced <= announced + 1'b1;
        end
      end
      if (b_lost) begin
        was_lost <= 1'b1;
      end else if (b_paired) begin
        was_lost <= 1'b0;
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

  a_write_behind_read_b :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_enable_b && pass_reading_b |-> writes_in_pass_b < pass_reads);

  a_no_write_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) frame_pending |-> !write_enable);

  // Branch sums go to the transform only while it is idle
  a_transform_free :
  assert property (@(posedge clk) disable iff (!rst_n) mac_valid && mac_last |-> !transform_busy);

  // Done exactly the fixed delay after the frame's end entered, with both lanes written
  a_fixed_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> ends_seen != frame
        && cycle == end_cycle[frame[2:0]] + CYCLE_W'(CHAN_FRAME_DELAY));

  a_outputs_before_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> FRAME_W'(frames_written - frame) inside {[1 : 3]});

  // Never write a bank that holds one of the two announced frames
  a_bank_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_write |-> (announced == 2'd0 || out_bank != last_bank)
        && (announced != 2'd2 || out_bank != previous_bank));

  // Pairing: no slot written twice, one A frame end waiting for B at a time, paired only while enabled
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) b_arrive_keep |-> !b_slot_taken);

  a_one_end_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end_taken |-> !b_end_pending);

  a_unpaired_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !b_enable |=> !b_paired);

  a_lost_unpairs :
  assert property (@(posedge clk) disable iff (!rst_n) b_lost |-> !b_paired);

  // Pairing events
  c_b_paired :
  cover property (@(posedge clk) disable iff (!rst_n) !b_paired ##1 b_paired);

  c_b_slip :
  cover property (@(posedge clk) disable iff (!rst_n) b_slip);

  c_b_lost :
  cover property (@(posedge clk) disable iff (!rst_n) b_lost);

  c_b_repaired :
  cover property (@(posedge clk) disable iff (!rst_n) was_lost && !b_paired ##1 b_paired);

  c_b_disabled_while_paired :
  cover property (@(posedge clk) disable iff (!rst_n) b_paired && !b_enable);

  a_mac_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) mac_valid |-> busy);

endmodule

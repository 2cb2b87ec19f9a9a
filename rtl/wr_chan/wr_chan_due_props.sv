// Frames waiting for their announcement

module wr_chan_due_props
  import wr_pkg::*;
#(
    parameter int unsigned DUE_W = 12
) (
    input logic clk,
    input logic rst_n,

    // Frame ends and announcements
    input logic [DUE_W-1:0] now,
    input logic [DUE_W-1:0] due_0,
    input logic [DUE_W-1:0] due_1,
    input logic [DUE_W-1:0] due_2,
    input logic [DUE_W-1:0] due_3,
    input logic [      2:0] ends_taken,
    input logic [      2:0] frame_count,

    // Pass schedule
    input logic       busy,
    input logic       next_lane,
    input logic [1:0] pass_frame_a,
    input logic [1:0] pass_frame_b,
    input logic       pass_start,

    // Antenna A intake
    input logic       intake_busy,
    input logic [3:0] intake_step,
    input logic       hold_frame_end,
    input logic       rotated_valid,
    input logic       rotated_frame_end,
    input logic       frame_pending,

    // Filter
    input logic       reading,
    input logic [8:0] reads,
    input logic [4:1] valid,
    input logic [4:1] last,
    input logic       mac_valid,
    input logic       mac_last
);

  // A pass holds the filter for 384 reads and five pipeline stages, so passes start at least
  // 390 cycles apart. A frame's announcement is due CHAN_FRAME_DELAY - 2 cycles after the first
  // cycle in which it waits.
  localparam int unsigned SINCE_W = 9;
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;
  localparam int unsigned PASS_CYCLES = 390;
  localparam logic [DUE_W-1:0] REMAIN_MAX = DUE_W'(CHAN_FRAME_DELAY - 2);

  logic [SINCE_W-1:0] since_start;
  logic [DUE_W-1:0] due[4];
  logic [2:0] pending_count;
  logic in_flight;
  logic [4:0] intake_stages;
  logic [1:0] offset[4];
  logic [3:0] pending;
  logic [DUE_W-1:0] remain[4];
  logic [2:0] passes[4];
  logic [1:0] a_ahead[4];
  logic [1:0] b_ahead[4];

  // Count cycles since the last pass started, saturating
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_start <= SINCE_MAX;
    end else if (pass_start) begin
      since_start <= SINCE_W'(1);
    end else if (since_start != SINCE_MAX) begin
      since_start <= since_start + 1'b1;
    end
  end

  assign due = '{due_0, due_1, due_2, due_3};
  assign pending_count = 3'(ends_taken - frame_count);
  assign in_flight = intake_busy && hold_frame_end;
  assign intake_stages = {intake_step, rotated_valid};

  // Per slot: pending, cycles left to its announcement, passes started since its frame end
  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      offset[slot]  = 2'(2'(slot) - frame_count[1:0]);
      pending[slot] = 3'(offset[slot]) < pending_count;
      remain[slot]  = DUE_W'(due[slot] - now);
      a_ahead[slot] = 2'(pass_frame_a - 2'(slot));
      b_ahead[slot] = 2'(pass_frame_b - 2'(slot));
      passes[slot]  = 3'(a_ahead[slot]) + 3'(b_ahead[slot]);
    end
  end

  // At most three frames wait for their announcement, because a frame end is taken only after
  // the B pass of the frame before, and six passes since a frame's end outlast its delay
  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pending_count <= 3'd3);

  // Filter pass progress against the cycles since its start
  a_idle_filter :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy || (!reading && valid == '0 && !mac_valid));

  a_idle_long :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy || since_start >= SINCE_W'(PASS_CYCLES));

  a_reading :
  assert property (@(posedge clk) disable iff (!rst_n)
      !reading || (reads <= 9'd383 && since_start >= SINCE_W'(reads) + 1'b1));

  for (genvar stage = 1; stage <= 4; stage++) begin : g_stage
    a_last_stage :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(valid[stage] && last[stage])
        || (!reading && since_start >= SINCE_W'(384 + stage)
            && (valid & 4'((1 << (stage - 1)) - 1)) == '0));
  end

  a_last_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mac_valid && mac_last) || (!reading && valid == '0 && since_start >= SINCE_W'(389)));

  // Lanes alternate, and a frame end waits for the B pass of the frame before
  a_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      2'(pass_frame_a - pass_frame_b) == 2'(next_lane));

  a_intake_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_busy == (intake_step != '0 || rotated_valid));

  a_intake_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      (intake_stages & (intake_stages - 1'b1)) == '0);

  a_intake_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rotated_valid || rotated_frame_end == hold_frame_end);

  a_one_end :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_pending && in_flight));

  a_ends_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      2'(ends_taken[1:0] - pass_frame_a) == 2'(frame_pending || in_flight));

  a_ends_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      !next_lane || !(frame_pending || in_flight));

  // Each waiting frame: its time left, the passes since its end, and the order of frames
  for (genvar slot = 0; slot < 4; slot++) begin : g_slot
    a_remain :
    assert property (@(posedge clk) disable iff (!rst_n)
        !pending[slot] || remain[slot] <= REMAIN_MAX);

    a_passes :
    assert property (@(posedge clk) disable iff (!rst_n)
        !pending[slot]
        || (b_ahead[slot] <= a_ahead[slot]
            && 3'(a_ahead[slot]) <= 3'(pending_count - 3'(offset[slot]))
            && 3'(b_ahead[slot]) + 3'd1 >= 3'(pending_count - 3'(offset[slot]))));

    a_elapsed :
    assert property (@(posedge clk) disable iff (!rst_n)
        !pending[slot] || passes[slot] == '0
        || 32'(REMAIN_MAX - remain[slot])
           >= PASS_CYCLES * (32'(passes[slot]) - 1) + 32'(since_start));

    for (genvar later = 0; later < 4; later++) begin : g_later
      a_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(pending[slot] && pending[later] && offset[later] > offset[slot])
          || remain[slot] < remain[later]);
    end
  end

endmodule

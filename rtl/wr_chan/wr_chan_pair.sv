// Antenna B pairing and skew buffer

module wr_chan_pair
  import wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings
    input logic       b_enable,
    input logic [7:0] loss_frames,

    // Antenna B's samples
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic signed [SAMPLE_W-1:0] in_i,
    input  logic signed [SAMPLE_W-1:0] in_q,
    input  logic        [  GAIN_W-1:0] in_gain,

    // Antenna A's samples as they enter the channelizer
    input logic a_accept,
    input logic a_frame_end,

    // Paired stream, one value for every A sample
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic signed [SAMPLE_W-1:0] out_i,
    output logic signed [SAMPLE_W-1:0] out_q,
    output logic                       out_frame_end,
    output logic        [  GAIN_W-1:0] out_gain,
    output logic                       out_present,

    // Status
    output logic b_slip,
    output logic b_lost,
    output logic b_paired
);

  // Indices wrap at 2^16, far beyond the lag of a paired B (B_LOSS_FRAMES of at most 255 frames),
  // and the lead over A stops at 2,047, so no comparison of indices wraps
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned LEAD_W = 12;
  localparam logic signed [LEAD_W-1:0] LEAD_MAX = LEAD_W'((1 << (LEAD_W - 1)) - 1);
  localparam logic signed [LEAD_W-1:0] LEAD_MIN = -LEAD_MAX;
  localparam logic signed [LEAD_W-1:0] LEAD_LIMIT = LEAD_W'(B_LEAD_SAMPLES);
  localparam int unsigned SLOT_W = $clog2(B_SKEW_SAMPLES);
  localparam int unsigned WAIT_W = $clog2(B_WAIT_CYCLES + 2);
  localparam int unsigned ENTRY_W = GAIN_W + 2 * SAMPLE_W;

  typedef logic signed [COUNT_W-1:0] count_t;

  logic        [       COUNT_W-1:0] a_next;
  logic                             end_pending;
  logic        [       COUNT_W-1:0] end_index;
  logic        [       COUNT_W-1:0] b_next;
  logic        [       COUNT_W-1:0] start_index;
  logic                             start_ahead;
  logic signed [        LEAD_W-1:0] lead;
  logic        [       COUNT_W-1:0] write_index;
  logic        [       COUNT_W-1:0] write_after;
  logic        [        WAIT_W-1:0] wait_cycles;

  logic                             arrive;
  logic        [       COUNT_W-1:0] arrive_index;
  logic                             arrive_keep;
  logic signed [        LEAD_W-1:0] arrive_lead;
  count_t                           arrive_behind;

  logic        [B_SKEW_SAMPLES-1:0] slot_valid;
  logic        [       ENTRY_W-1:0] slot_data      [B_SKEW_SAMPLES];
  logic        [        SLOT_W-1:0] write_slot;
  logic        [       ENTRY_W-1:0] write_entry;

  logic                             a_has_index;
  logic                             cut;
  logic                             before_start;
  logic                             deadline;
  logic                             take_real;
  logic                             take_absent;
  logic                             take_missing;
  logic                             hand;
  logic                             hand_frame_end;
  logic                             frame_absent;
  logic                             frame_missing;
  logic                             frame_slip;
  logic        [               7:0] slip_run;
  logic        [               7:0] slip_limit;
  logic                             declare_lost;
  logic        [        GAIN_W-1:0] last_gain;

  // Count antenna A's samples and the cycles since its last frame end, and hold the index of
  // that frame end until B's value for it is handed on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_next      <= '0;
      wait_cycles <= '0;
      end_pending <= 1'b0;
      end_index   <= '0;
    end else begin
      if (a_accept) begin
        a_next <= a_next + 1'b1;
      end
      if (a_accept && a_frame_end) begin
        wait_cycles <= WAIT_W'(1);
        end_pending <= 1'b1;
        end_index   <= a_next;
      end else begin
        if (wait_cycles <= WAIT_W'(B_WAIT_CYCLES)) begin
          wait_cycles <= wait_cycles + 1'b1;
        end
        if (hand && hand_frame_end) begin
          end_pending <= 1'b0;
        end
      end
    end
  end

  // Number each arriving B sample, starting a pairing at the A sample that enters with it
  assign in_ready      = rst_n;
  assign arrive        = in_valid && in_ready && b_enable;
  assign arrive_index  = b_paired ? b_next : a_next;
  assign arrive_lead   = b_paired ? lead : '0;
  // Compare with the index before this cycle's hand-over, which keeps the slot writes off the
  // hand-over path: a sample for that index cannot be handed on as B's own in this cycle, and one
  // taken as zero in this cycle is cut by the wait
  assign arrive_behind = count_t'(arrive_index - write_index);
  assign cut           = deadline && (count_t'(arrive_index - end_index) <= 0);
  assign arrive_keep   = arrive && (arrive_lead <= LEAD_LIMIT) && (arrive_behind >= 0) && !cut;

  assign write_slot    = arrive_index[SLOT_W-1:0];
  assign write_entry   = {in_gain, in_q, in_i};

  always_ff @(posedge clk) begin
    if (arrive_keep) begin
      slot_data[write_slot] <= write_entry;
    end
  end

  // Choose the value for each A sample that has entered: B's own, zero before B starts, or zero
  // once the wait for the frame has run out
  assign a_has_index    = count_t'(a_next - write_index) > 0;
  assign deadline       = end_pending && (wait_cycles > WAIT_W'(B_WAIT_CYCLES));
  assign before_start   = !b_paired || start_ahead;
  assign take_real      = a_has_index && !before_start && slot_valid[write_index[SLOT_W-1:0]];
  assign take_absent    = a_has_index && before_start;
  assign take_missing   = a_has_index && !before_start && !take_real && deadline;

  assign out_valid      = take_real || take_absent || take_missing;
  assign hand           = out_valid && out_ready;
  assign hand_frame_end = end_pending && (write_index == end_index);
  assign write_after    = hand ? write_index + 1'b1 : write_index;

  always_comb begin
    {out_gain, out_q, out_i} = {last_gain, {2 * SAMPLE_W{1'b0}}};
    if (take_real) begin
      {out_gain, out_q, out_i} = slot_data[write_index[SLOT_W-1:0]];
    end
  end

  assign out_frame_end = hand_frame_end;
  assign out_present   = !(frame_absent || frame_missing || take_absent || take_missing);

  // A slip is a frame with a sample taken as zero while paired
  assign frame_slip    = hand && hand_frame_end && b_paired && (frame_missing || take_missing);
  assign slip_limit    = (loss_frames == '0) ? 8'd1 : loss_frames;
  assign declare_lost  = frame_slip && (slip_run + 1'b1 >= slip_limit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index   <= '0;
      frame_absent  <= 1'b0;
      frame_missing <= 1'b0;
      last_gain     <= GAIN_RESET;
    end else if (hand) begin
      write_index <= write_index + 1'b1;
      if (hand_frame_end) begin
        frame_absent  <= 1'b0;
        frame_missing <= 1'b0;
      end else begin
        frame_absent  <= frame_absent || take_absent;
        frame_missing <= frame_missing || take_missing;
      end
      if (take_real) begin
        last_gain <= out_gain;
      end
    end
  end

  // Track the pairing: start at the first sample, lose it after the set run of slips
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_paired    <= 1'b0;
      b_next      <= '0;
      start_index <= '0;
      start_ahead <= 1'b0;
      lead        <= '0;
      slip_run    <= '0;
      b_slip      <= 1'b0;
      b_lost      <= 1'b0;
    end else begin
      b_slip <= frame_slip;
      b_lost <= declare_lost;
      if (!b_enable || declare_lost) begin
        b_paired <= 1'b0;
        slip_run <= '0;
      end else begin
        if (arrive) begin
          b_next <= arrive_index + 1'b1;
          if (!b_paired) begin
            b_paired    <= 1'b1;
            start_index <= arrive_index;
            start_ahead <= count_t'(arrive_index - write_after) > 0;
            slip_run    <= '0;
          end
        end
        if (frame_slip) begin
          slip_run <= slip_run + 1'b1;
        end else if (hand && hand_frame_end && b_paired && !before_start) begin
          slip_run <= '0;
        end
      end
      if (start_ahead && hand && (write_after == start_index)) begin
        start_ahead <= 1'b0;
      end
      // Hold a lead that reached its limit there, so that B stays dropped until it is lost rather
      // than landing on the wrong entry once A catches up by the limit
      if (arrive && !b_paired) begin
        lead <= a_accept ? LEAD_W'(0) : LEAD_W'(1);
      end else if (arrive && !a_accept && lead != LEAD_MAX) begin
        lead <= lead + 1'b1;
      end else if (!arrive && a_accept && lead != LEAD_MIN && lead != LEAD_MAX) begin
        lead <= lead - 1'b1;
      end
    end
  end

  // Mark slots filled and emptied; drop every waiting sample when the pairing ends
  always_ff @(posedge clk) begin
    if (!rst_n || !b_enable || declare_lost) begin
      slot_valid <= '0;
    end else begin
      if (take_real && hand) begin
        slot_valid[write_index[SLOT_W-1:0]] <= 1'b0;
      end
      if (arrive_keep) begin
        slot_valid[write_slot] <= 1'b1;
      end
    end
  end

endmodule

// Search FFT assertions

module wr_fft_checker
  import wr_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           gate_enable,
    input logic                           table_busy,
    input logic                           engine_busy,
    input logic                           finish_busy,
    input logic                           req_valid,
    input logic                           req_ready,
    input logic        [   CHANNEL_W-1:0] req_channel,
    input logic        [             2:0] req_scale_first,
    input logic        [             2:0] req_scale_second,
    input logic                           req_combined,
    input logic        [             2:0] req_lane1_scale_first,
    input logic        [             2:0] req_lane1_scale_second,
    input logic                           clear_valid,
    input logic        [   CHANNEL_W-1:0] clear_channel,
    input logic                           job_valid,
    input logic        [   CHANNEL_W-1:0] job_channel,
    input logic        [  FFT_LOG2_W-1:0] job_log2_points,
    input logic                           job_combined,
    input logic                           summary_valid,
    input logic                           summary_ready,
    input logic                           summary_combined,
    input logic                           summary_lane1_present,
    input logic        [       LANES-1:0] summary_lane_weighted,
    input logic                           detect_valid,
    input logic                           detect_ready,
    input logic        [   CHANNEL_W-1:0] detect_channel,
    input logic                           detect_hit,
    input logic                           kept_taken,
    input logic        [NUM_CHANNELS-1:0] kept_valid,
    input logic                           kept_lanes_differ,
    input logic                           own_hit,
    input logic        [       LANES-1:0] own_lane_weighted,
    input logic        [       LANES-1:0] detect_lane_weighted,
    input logic                           detect_aided,
    input logic                           summary_aid_active,
    input logic                           summary_aided_found,
    input logic                           own_aided,
    input logic                           own_aid_active,
    input logic                           full_passed,
    input logic                           butterfly_valid,
    input logic        [             1:0] butterfly_shift,
    input logic signed [            16:0] butterfly_sum_re,
    input logic signed [            16:0] butterfly_sum_im,
    input logic signed [            33:0] butterfly_rotated_re,
    input logic signed [            33:0] butterfly_rotated_im,
    input logic                           lane1_enable,
    input logic                           lane1_butterfly_valid,
    input logic        [             1:0] lane1_butterfly_shift,
    input logic signed [            16:0] lane1_butterfly_sum_re,
    input logic signed [            16:0] lane1_butterfly_sum_im,
    input logic signed [            33:0] lane1_butterfly_rotated_re,
    input logic signed [            33:0] lane1_butterfly_rotated_im
);

  // A result lands within 8 ms of its request
  localparam int unsigned DEADLINE_CYCLES = 640000;
  localparam int unsigned CYCLE_W = 32;

  logic [   CYCLE_W-1:0] cycle;
  logic [   CYCLE_W-1:0] waiting_since   [NUM_CHANNELS];
  logic [   CYCLE_W-1:0] running_since   [NUM_CHANNELS];
  logic [   CYCLE_W-1:0] job_started;
  logic [FFT_LOG2_W-1:0] job_log2;
  logic                  job_is_combined;
  logic                  accept;

  assign accept = req_valid && req_ready && !(clear_valid && clear_channel == req_channel);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle           <= '0;
      job_started     <= '0;
      job_log2        <= '0;
      job_is_combined <= 1'b0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        waiting_since[channel] <= '0;
        running_since[channel] <= '0;
      end
    end else begin
      cycle <= cycle + 1'b1;
      if (accept) begin
        waiting_since[req_channel] <= cycle;
      end
      if (job_valid) begin
        running_since[job_channel] <= waiting_since[job_channel];
        job_started                <= cycle;
        job_log2                   <= job_log2_points;
        job_is_combined            <= job_combined;
      end
    end
  end

  // Gate open in reset and whenever work is queued, running or held
  a_gate_in_reset :
  assert property (@(posedge clk) !rst_n |-> gate_enable)
  else $error("%m: clock gate closed during reset");

  a_gate_with_work :
  assert property (@(posedge clk) disable iff (!rst_n)
      (table_busy || engine_busy || finish_busy || detect_valid) |-> gate_enable)
  else $error("%m: clock gate closed with a job queued or running");

  // Halves differ by one scale step at most, compared in four bits because 7 is a legal scale
  function automatic logic one_step(input logic [2:0] first, input logic [2:0] second);
    one_step = ({1'b0, first} <= {1'b0, second} + 4'd1) && ({1'b0, second} <= {1'b0, first} + 4'd1);
  endfunction

  a_scale_step :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> one_step(
      req_scale_first, req_scale_second
  ) && (!req_combined || one_step(
      req_lane1_scale_first, req_lane1_scale_second
  )))
  else $error("%m: window halves differ by more than one scale step");

  // Accept every request at once
  a_request_ready :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_ready)
  else $error("%m: request not accepted");

  // Finish the engine's share of a job within its budget, a combined one with its sum pass and
  // two reciprocals
  function automatic logic [CYCLE_W-1:0] job_budget(input logic [FFT_LOG2_W-1:0] log2_points,
                                                    input logic combined);
    logic [CYCLE_W-1:0] points;
    points = CYCLE_W'(1) << log2_points;
    job_budget = (points >> 2) + CYCLE_W'(log2_points) * ((points >> 1) + 16) + points + 32;
    if (combined) begin
      job_budget = job_budget + points + 192;
    end
  endfunction

  a_job_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      summary_valid && summary_ready |-> cycle - job_started <= job_budget(
      job_log2, job_is_combined
  ))
  else
    $error(
        "%m: job took %0d cycles, budget %0d",
        cycle - job_started,
        job_budget(
            job_log2, job_is_combined
        )
    );

  // Deliver every result within 8 ms of its request
  a_result_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      detect_valid && detect_ready |->
          cycle - running_since[detect_channel] <= DEADLINE_CYCLES)
  else
    $error(
        "%m: result for channel %0d %0d cycles after its request",
        detect_channel,
        cycle - running_since[detect_channel]
    );

  // Report a kept hit with the channel's next result, and drop it on a restart
  a_kept_reported :
  assert property (@(posedge clk) disable iff (!rst_n) kept_taken |=> detect_valid && detect_hit)
  else $error("%m: kept hit not reported");

  a_kept_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) clear_valid |=> !kept_valid[$past(
      clear_channel
  )])
  else $error("%m: kept hit left after a restart");

  // A newer hit that weights other lanes than the kept hit reports its own fields
  a_kept_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      kept_taken && kept_lanes_differ && own_hit |=>
          detect_lane_weighted == $past(own_lane_weighted))
  else $error("%m: kept hit of other lanes reported over a newer hit");

  // An aided result is a hit, chosen only when the full test of an aided job failed
  a_aided_hit :
  assert property (@(posedge clk) disable iff (!rst_n) detect_valid && detect_aided |-> detect_hit)
  else $error("%m: aided result without a hit");

  a_aided_selected :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_aided |-> own_aid_active && !full_passed)
  else $error("%m: aided peak selected outside an aided job or over a full hit");

  a_plain_no_aided :
  assert property (@(posedge clk) disable iff (!rst_n)
      summary_valid && !summary_aid_active |-> !summary_aided_found)
  else $error("%m: aided bins found in a job without aiding");

  // Block floating point never overflows: every butterfly result fits 16 bits before rounding
  function automatic logic fits(input logic signed [33:0] value, input logic [5:0] shift);
    logic signed [33:0] scaled;
    scaled = value >>> shift;
    fits   = (scaled >= -34'sd32768) && (scaled <= 34'sd32767);
  endfunction

  a_butterfly_range :
  assert property (@(posedge clk) disable iff (!rst_n) butterfly_valid |-> fits(
      34'(butterfly_sum_re), 6'(butterfly_shift)
  ) && fits(
      34'(butterfly_sum_im), 6'(butterfly_shift)
  ) && fits(
      butterfly_rotated_re, 6'd15 + 6'(butterfly_shift)
  ) && fits(
      butterfly_rotated_im, 6'd15 + 6'(butterfly_shift)
  ))
  else $error("%m: butterfly result out of range at shift %0d", butterfly_shift);

  a_lane1_butterfly_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane1_enable && lane1_butterfly_valid |-> fits(
      34'(lane1_butterfly_sum_re), 6'(lane1_butterfly_shift)
  ) && fits(
      34'(lane1_butterfly_sum_im), 6'(lane1_butterfly_shift)
  ) && fits(
      lane1_butterfly_rotated_re, 6'd15 + 6'(lane1_butterfly_shift)
  ) && fits(
      lane1_butterfly_rotated_im, 6'd15 + 6'(lane1_butterfly_shift)
  ))
  else $error("%m: lane 1 butterfly result out of range at shift %0d", lane1_butterfly_shift);

  // A window of one antenna weights lane 0 alone
  a_single_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      summary_valid && summary_ready && !summary_combined |-> summary_lane_weighted == 2'b01)
  else $error("%m: single-antenna window with lane weights %b", summary_lane_weighted);

  // An absent lane 1 never has weight
  a_absent_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      summary_valid && summary_ready && summary_combined && !summary_lane1_present |->
          !summary_lane_weighted[1])
  else $error("%m: absent lane 1 weighted");

  // Cover points
  c_combined_both :
  cover property (@(posedge clk) disable iff (!rst_n)
      summary_valid && summary_ready && summary_combined && summary_lane_weighted == 2'b11);

  c_combined_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      summary_valid && summary_ready && summary_combined && (^summary_lane_weighted));

  c_combined_zero_floor :
  cover property (@(posedge clk) disable iff (!rst_n)
      summary_valid && summary_ready && summary_combined &&
      (!summary_lane_weighted[0] || (summary_lane1_present && !summary_lane_weighted[1])));

  c_kept_lanes_differ :
  cover property (@(posedge clk) disable iff (!rst_n) kept_taken && kept_lanes_differ);

  c_aided_none :
  cover property (@(posedge clk) disable iff (!rst_n)
      summary_valid && summary_ready && summary_aid_active && !summary_aided_found);

  c_aided_sent :
  cover property (@(posedge clk) disable iff (!rst_n)
      detect_valid && detect_ready && detect_aided);

endmodule

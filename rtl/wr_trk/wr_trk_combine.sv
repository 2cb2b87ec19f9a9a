// Maximal-ratio lane combiner

module wr_trk_combine
  import wr_pkg::*;
  import wr_trk_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           entry_valid,
    input  combine_entry_t                 entry,
    input  logic                           entry_frame,
    output logic                           entry_ready,
    input  logic                           read_enable,
    input  logic           [CHANNEL_W-1:0] read_channel,
    output weights_t                       read_word,
    output logic           [   GAIN_W-1:0] read_gain          [2],
    output logic                           cover_both_weighted,
    output logic                           cover_switch,
    output logic                           cover_absent,
    output logic                           cover_below_minimum
);

  localparam int unsigned MUL_P_W = COMBINE_PRODUCT_W;
  localparam int unsigned RECIP_EXP_W = COMBINE_EXP_W;
  localparam int unsigned SQUARE_W = COMBINE_SQUARE_W;
  localparam int unsigned CONJ_W = COMBINE_CONJ_W;
  localparam int unsigned ENTRY_W = $bits(combine_entry_t);
  localparam int unsigned QUEUE_COUNT_W = $clog2(NUM_CHANNELS + 1);
  localparam int unsigned MAG_W = COMBINE_MAG_W;
  localparam logic [VARIANCE_W_EST-1:0] VARIANCE_MAX = '1;
  localparam logic [ERROR_SQUARE_W-1:0] ERROR_SQUARE_MAX = '1;
  localparam logic signed [UNIT_W-1:0] UNIT_ONE = UNIT_W'(1 << 15);
  localparam logic signed [MUL_P_W-1:0] ESTIMATE_HIGH = (MUL_P_W'(1) <<< (ESTIMATE_W - 1)) - 1;
  localparam logic signed [MUL_P_W-1:0] ESTIMATE_LOW = -(MUL_P_W'(1) <<< (ESTIMATE_W - 1));



  combine_step_e                         step;
  combine_step_e                         after_wait;

  // Queue
  // verilator lint_off UNUSEDSIGNAL
  // The queue cannot fill, which the checker asserts.
  logic                                  queue_valid;
  logic                                  queue_pop;
  combine_entry_t                        queue_head;
  logic                                  queue_frame;
  logic           [   QUEUE_COUNT_W-1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                                  write_enable;
  logic                                  write_blocked;
  logic                                  load_done;
  estimates_t                            held;
  estimates_t                            incoming;

  // Working state of one update
  combine_entry_t                        work;
  logic                                  work_frame;
  logic signed    [      ESTIMATE_W-1:0] h                [2] [2];
  logic           [  VARIANCE_W_EST-1:0] variance         [2];
  logic           [ESTIMATE_COUNT_W-1:0] count            [2];
  logic           [          GAIN_W-1:0] lane_gain        [2];
  logic                                  reference_lane;
  logic                                  stale1;
  logic                                  pending;
  logic           [         ANGLE_W-1:0] delta;
  logic           [         ANGLE_W-1:0] lane_angle       [2];
  logic signed    [        ESTIMATE_W:0] increment        [2] [2];
  logic signed    [      ESTIMATE_W+3:0] projection       [2];
  logic                                  pull             [2];
  logic           [        SQUARE_W-1:0] square           [2];
  logic           [           MAG_W-1:0] mag              [2];
  logic           [           SNR_W-1:0] snr              [2];
  logic           [ SHARE_AVERAGE_W-1:0] snr_average      [2];
  logic           [   SHARE_COUNT_W-1:0] share_count;
  logic           [                 3:0] share_shift;
  logic           [                15:0] recip_mantissa   [2];
  logic           [     RECIP_EXP_W-1:0] recip_exponent   [2];
  logic           [     RECIP_EXP_W-1:0] held_exponent    [2];
  logic signed    [          UNIT_W-1:0] unit             [2];
  logic signed    [          CONJ_W-1:0] conj             [2] [2];
  weights_t                              result;

  // Combinational helpers
  logic signed    [         MUL_P_W-1:0] product          [4];
  logic           [                15:0] recip_m          [2];
  logic           [     RECIP_EXP_W-1:0] recip_e          [2];
  logic signed    [            GAIN_W:0] gain_delta       [2];
  logic signed    [      ESTIMATE_W+1:0] target           [2] [2];
  logic                                  present          [2];
  logic                                  above_minimum    [2];
  logic                                  weighted         [2];
  logic                                  change;
  logic           [         ANGLE_W-1:0] angle            [2];
  logic           [        OFFSET_W-1:0] lane_offset      [2];
  logic           [        OFFSET_W-1:0] common_offset;
  logic signed    [        WEIGHT_W-1:0] weight_raw       [2] [2];
  logic           [                15:0] sum_mantissa;
  logic           [     RECIP_EXP_W-1:0] sum_exponent;

  // Exponential average with rounding, or the new value for a shift of zero
  function automatic logic signed [VARIANCE_W_EST+1:0] average(
      input logic signed [VARIANCE_W_EST+1:0] old_value,
      input logic signed [VARIANCE_W_EST+1:0] new_value, input logic [3:0] shift);
    logic signed [VARIANCE_W_EST+2:0] half;
    half = (VARIANCE_W_EST + 3)'(1) << shift >> 1;
    if (shift == '0) begin
      average = new_value;
    end else begin
      average = old_value + (VARIANCE_W_EST + 2)'(((VARIANCE_W_EST + 3)'(new_value) -
          (VARIANCE_W_EST + 3)'(old_value) + half) >>> shift);
    end
  endfunction

  // Averaging shift for a count: log2(count), at most the span
  function automatic logic [3:0] span_shift(input logic [ESTIMATE_COUNT_W:0] value,
                                            input logic [2:0] span);
    logic [RECIP_EXP_W-1:0] position;
    position = leading_one(MAG_W'(value));
    span_shift = (position > RECIP_EXP_W'(span) + RECIP_EXP_W'(SPAN_BASE)) ?
        4'(span) + 4'(SPAN_BASE) : 4'(position);
  endfunction

  function automatic logic signed [ESTIMATE_W-1:0] saturate_estimate(
      input logic signed [MUL_P_W-1:0] value);
    if (value > ESTIMATE_HIGH) begin
      saturate_estimate = {1'b0, {(ESTIMATE_W - 1) {1'b1}}};
    end else if (value < ESTIMATE_LOW) begin
      saturate_estimate = {1'b1, {(ESTIMATE_W - 1) {1'b0}}};
    end else begin
      saturate_estimate = ESTIMATE_W'(value);
    end
  endfunction

  function automatic logic [MAG_W-1:0] magnitude(input logic signed [ESTIMATE_W-1:0] re,
                                                 input logic signed [ESTIMATE_W-1:0] im);
    logic [MAG_W-1:0] x;
    logic [MAG_W-1:0] y;
    x = MAG_W'(re < 0 ? -MAG_W'(re) : MAG_W'(re));
    y = MAG_W'(im < 0 ? -MAG_W'(im) : MAG_W'(im));
    magnitude = (x > y) ? x + (y >> 1) : y + (x >> 1);
  endfunction

  // Take one entry at a time from the queue
  wr_fifo #(
      .WIDTH(ENTRY_W + 1),
      .DEPTH(NUM_CHANNELS)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (entry_valid),
      .in_ready (entry_ready),
      .in_data  ({entry, entry_frame}),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data ({queue_head, queue_frame}),
      .count    (queue_count)
  );

  assign queue_pop = (step == STEP_IDLE) && queue_valid;

  assign held = '{
          h0_i: h[0][0],
          h0_q: h[0][1],
          h1_i: h[1][0],
          h1_q: h[1][1],
          variance0: variance[0],
          variance1: variance[1],
          count0: count[0],
          count1: count[1],
          gain0: lane_gain[0],
          gain1: lane_gain[1],
          reference_lane: reference_lane,
          stale1: stale1,
          pending: pending,
          delta: delta,
          share0: snr_average[0],
          share1: snr_average[1],
          share_count: share_count
      };

  // The tracker reads a channel's word on port A, so hold a write to the word it reads
  assign write_blocked = read_enable && (read_channel == work.channel);
  assign write_enable  = (step == STEP_WRITE) && !write_blocked;

  // Load the estimates a pair of words a cycle, and store them in the weights' first steps
  wr_trk_combine_memories u_memories (
      .clk         (clk),
      .rst_n       (rst_n),
      .load_start  (queue_pop),
      .load_channel(queue_head.channel),
      .loading     (step == STEP_LOAD),
      .store_start (step == STEP_UNIT_RECIP),
      .channel     (work.channel),
      .held        (held),
      .incoming    (incoming),
      .load_done   (load_done),
      .read_enable (read_enable),
      .read_channel(read_channel),
      .read_word   (read_word),
      .read_gain   (read_gain),
      .write_enable(write_enable),
      .write_word  (result),
      .write_gain  (lane_gain)
  );

  // Multipliers, reciprocals, tables and the selection of their operands
  wr_trk_combine_math u_math (
      .clk           (clk),
      .step          (step),
      .negative      (work.negative),
      .prompt        ('{'{work.prompt0_i, work.prompt0_q}, '{work.prompt1_i, work.prompt1_q}}),
      .prompt_gain   ('{work.gain0, work.gain1}),
      .h             (h),
      .variance      (variance),
      .count         (count),
      .lane_gain     (lane_gain),
      .reference_lane(reference_lane),
      .stale1        (stale1),
      .delta         (delta),
      .lane_angle    (lane_angle),
      .increment     (increment),
      .projection    (projection),
      .square        (square),
      .mag           (mag),
      .snr           (snr),
      .snr_average   (snr_average),
      .share_count   (share_count),
      .recip_mantissa(recip_mantissa),
      .recip_exponent(recip_exponent),
      .held_exponent (held_exponent),
      .sum_mantissa  (sum_mantissa),
      .sum_exponent  (sum_exponent),
      .unit          (unit),
      .conj          (conj),
      .weight_raw    (weight_raw),
      .product       (product),
      .recip_m       (recip_m),
      .recip_e       (recip_e),
      .gain_delta    (gain_delta),
      .target        (target),
      .present       (present),
      .above_minimum (above_minimum),
      .weighted      (weighted),
      .change        (change),
      .share_shift   (share_shift),
      .lane_offset   (lane_offset),
      .common_offset (common_offset),
      .angle         (angle)
  );

  // Step through one update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= STEP_IDLE;
      after_wait <= STEP_IDLE;
      cover_both_weighted <= 1'b0;
      cover_switch <= 1'b0;
      cover_absent <= 1'b0;
      cover_below_minimum <= 1'b0;
    end else begin
      cover_both_weighted <= 1'b0;
      cover_switch <= 1'b0;
      cover_absent <= 1'b0;
      cover_below_minimum <= 1'b0;

      case (step)
        STEP_IDLE: begin
          if (queue_valid) begin
            work <= queue_head;
            work_frame <= queue_frame;
            step <= STEP_LOAD;
          end
        end

        // Shift each pair in as it arrives, and restart on a burst's first symbol, and lane 1
        // when it returns, once the last pair is in
        STEP_LOAD: begin
          estimates_t loaded;
          loaded = incoming;
          if (load_done) begin
            if (work.first) begin
              loaded = '0;
              loaded.gain0 = work.gain0;
              loaded.gain1 = work.gain1;
            end
            if (work.absent) begin
              loaded.stale1 = 1'b1;
              cover_absent <= 1'b1;
            end else if (loaded.stale1) begin
              loaded.stale1 = 1'b0;
              loaded.count1 = '0;
              loaded.gain1  = work.gain1;
            end
            step <= STEP_GAIN;
          end
          h[0][0] <= loaded.h0_i;
          h[0][1] <= loaded.h0_q;
          h[1][0] <= loaded.h1_i;
          h[1][1] <= loaded.h1_q;
          variance[0] <= loaded.variance0;
          variance[1] <= loaded.variance1;
          count[0] <= loaded.count0;
          count[1] <= loaded.count1;
          lane_gain[0] <= loaded.gain0;
          lane_gain[1] <= loaded.gain1;
          reference_lane <= loaded.reference_lane;
          stale1 <= loaded.stale1;
          pending <= loaded.pending;
          delta <= loaded.delta;
          snr_average[0] <= loaded.share0;
          snr_average[1] <= loaded.share1;
          share_count <= loaded.share_count;
        end

        // Bring the estimates to each lane's gain
        STEP_GAIN: begin
          step <= STEP_WAIT;
          after_wait <= STEP_GAIN_TAKE;
        end
        STEP_GAIN_TAKE: begin
          for (int lane = 0; lane < 2; lane++) begin
            if (gain_delta[lane] != '0) begin
              h[lane][0] <= saturate_estimate(product[2*lane] >>> 14);
              h[lane][1] <= saturate_estimate(product[2*lane+1] >>> 14);
            end
          end
          step <= STEP_POWER;
        end
        STEP_POWER: begin
          step <= STEP_WAIT;
          after_wait <= STEP_POWER_TAKE;
        end
        STEP_POWER_TAKE: begin
          for (int lane = 0; lane < 2; lane++) begin
            logic [MUL_P_W-1:0] scaled;
            scaled = MUL_P_W'(product[lane]) >> 14;
            if (gain_delta[lane] != '0) begin
              variance[lane] <= (scaled > MUL_P_W'(VARIANCE_MAX)) ? VARIANCE_MAX :
                  VARIANCE_W_EST'(scaled);
              lane_gain[lane] <= GAIN_W'(lane_gain[lane] + GAIN_W'(gain_delta[lane]));
            end
          end
          step <= STEP_PHASOR_RECIP;
        end

        // Angle of each lane's estimate before the update
        STEP_PHASOR_RECIP: begin
          for (int lane = 0; lane < 2; lane++) begin
            mag[lane] <= magnitude(h[lane][0], h[lane][1]);
          end
          step <= STEP_PHASOR;
        end
        STEP_PHASOR: begin
          held_exponent <= recip_e;
          step <= STEP_WAIT;
          after_wait <= STEP_PHASOR_TAKE;
        end
        STEP_PHASOR_TAKE: begin
          for (int lane = 0; lane < 2; lane++) begin
            lane_angle[lane] <= (lane == 32'(reference_lane)) ? angle[1] : angle[0];
            pull[lane] <= mag[lane] >= MAG_W'(ESTIMATE_MIN << ESTIMATE_FRACTION);
          end
          step <= STEP_ERROR;
        end

        // Average the estimates and the squared errors
        STEP_ERROR: begin
          step <= STEP_WAIT;
          after_wait <= STEP_ERROR_TAKE;
        end

        // Hold the squared errors a cycle, which keeps the adders apart from the averages
        STEP_ERROR_TAKE: begin
          for (int lane = 0; lane < 2; lane++) begin
            logic [MUL_P_W-1:0] lane_square;
            lane_square = MUL_P_W'(product[2*lane]) + MUL_P_W'(product[2*lane+1]);
            square[lane] <= (lane_square > MUL_P_W'(ERROR_SQUARE_MAX)) ? SQUARE_W'(ERROR_SQUARE_MAX) :
                SQUARE_W'(lane_square);
          end
          step <= STEP_UPDATE;
        end
        STEP_UPDATE: begin
          for (int lane = 0; lane < 2; lane++) begin
            logic [3:0] variance_shift;
            logic [3:0] estimate_shift;
            logic signed [ESTIMATE_W-1:0] updated[2];
            variance_shift = span_shift((ESTIMATE_COUNT_W + 1)'(count[lane]), work.span);
            estimate_shift = span_shift((ESTIMATE_COUNT_W + 1)'(count[lane]) + 1'b1, work.span);
            increment[lane][0] <= '0;
            increment[lane][1] <= '0;
            if (!(lane == 1 && stale1)) begin
              if (count[lane] == '0) begin
                h[lane][0] <= ESTIMATE_W'(target[lane][0]);
                h[lane][1] <= ESTIMATE_W'(target[lane][1]);
                variance[lane] <= '0;
              end else begin
                variance[lane] <= VARIANCE_W_EST'(average(
                    (VARIANCE_W_EST + 2)'(variance[lane]),
                    (VARIANCE_W_EST + 2)'({
                      ERROR_SQUARE_W'(square[lane]), VARIANCE_FRACTION'(0)
                    }),
                    variance_shift
                ));
                for (int rail = 0; rail < 2; rail++) begin
                  updated[rail] = ESTIMATE_W'(average(
                      (VARIANCE_W_EST + 2)'(h[lane][rail]),
                      (VARIANCE_W_EST + 2)'(target[lane][rail]),
                      estimate_shift
                  ));
                  h[lane][rail] <= updated[rail];
                  // In FRAME at the full span, a step along the estimate is pulled back to a quarter
                  if (work_frame && estimate_shift == 4'(work.span) + 4'(SPAN_BASE)) begin
                    increment[lane][rail] <= (ESTIMATE_W + 1)'(updated[rail]) -
                        (ESTIMATE_W + 1)'(h[lane][rail]);
                  end
                end
              end
              count[lane] <= (count[lane] == '1) ? count[lane] : count[lane] + 1'b1;
            end
          end
          step <= STEP_PROJECT;
        end

        // Take three quarters of the step's part along each estimate back out of the estimate, so
        // that the estimate's magnitude averages over four times the span and its phase over one
        STEP_PROJECT: begin
          step <= STEP_WAIT;
          after_wait <= STEP_PROJECT_TAKE;
        end
        STEP_PROJECT_TAKE: begin
          for (int lane = 0; lane < 2; lane++) begin
            logic signed [ESTIMATE_W+3:0] along;
            along = (ESTIMATE_W + 4)'((product[2*lane] + product[2*lane+1]) >>> 15);
            projection[lane] <= along + (along <<< 1);
          end
          step <= STEP_PULL;
        end
        STEP_PULL: begin
          step <= STEP_WAIT;
          after_wait <= STEP_PULL_TAKE;
        end
        STEP_PULL_TAKE: begin
          for (int lane = 0; lane < 2; lane++) begin
            if (pull[lane]) begin
              h[lane][0] <= h[lane][0] - ESTIMATE_W'(product[2*lane] >>> 17);
              h[lane][1] <= h[lane][1] - ESTIMATE_W'(product[2*lane+1] >>> 17);
            end
          end
          step <= pending ? STEP_ROTATE0 : STEP_SQUARE;
        end

        // Turn both estimates with the loop at a reference lane change
        STEP_ROTATE0: begin
          step <= STEP_WAIT;
          after_wait <= STEP_ROTATE0_TAKE;
        end
        STEP_ROTATE0_TAKE, STEP_ROTATE1_TAKE: begin
          h[step==STEP_ROTATE1_TAKE][0] <= saturate_estimate((product[0] + product[1]) >>> 15);
          h[step==STEP_ROTATE1_TAKE][1] <= saturate_estimate((product[2] - product[3]) >>> 15);
          if (step == STEP_ROTATE0_TAKE) begin
            step <= STEP_ROTATE1;
          end else begin
            reference_lane <= !reference_lane;
            pending <= 1'b0;
            step <= STEP_SQUARE;
          end
        end
        STEP_ROTATE1: begin
          step <= STEP_WAIT;
          after_wait <= STEP_ROTATE1_TAKE;
        end

        // Signal-to-noise ratio of each lane
        STEP_SQUARE: begin
          step <= STEP_WAIT;
          after_wait <= STEP_SQUARE_TAKE;
        end
        STEP_SQUARE_TAKE: begin
          for (int lane = 0; lane < 2; lane++) begin
            square[lane] <= SQUARE_W'(product[2*lane]) + SQUARE_W'(product[2*lane+1]);
            mag[lane] <= magnitude(h[lane][0], h[lane][1]);
          end
          step <= STEP_SNR;
        end
        STEP_SNR: begin
          recip_mantissa <= recip_m;
          recip_exponent <= recip_e;
          step <= STEP_WAIT;
          after_wait <= STEP_SNR_TAKE;
        end
        STEP_SNR_TAKE: begin
          for (int lane = 0; lane < 2; lane++) begin
            snr[lane] <= weighted[lane] ?
                SNR_W'(MUL_P_W'(product[lane]) >> (7'(recip_exponent[lane]) + 7'(15 - SNR_FRACTION))) : '0;
            if (present[lane] && !above_minimum[lane]) begin
              cover_below_minimum <= 1'b1;
            end
          end
          cover_both_weighted <= weighted[0] && weighted[1];
          step <= STEP_AVERAGE;
        end

        // Average each lane's S for B share while lane 1 has weight
        STEP_AVERAGE: begin
          if (!weighted[1]) begin
            share_count <= '0;
          end else begin
            for (int lane = 0; lane < 2; lane++) begin
              snr_average[lane] <= SHARE_AVERAGE_W'(average(
                  (VARIANCE_W_EST + 2)'(snr_average[lane]),
                  (VARIANCE_W_EST + 2)'({
                    snr[lane], SHARE_AVERAGE_FRACTION'(0)
                  }),
                  share_shift
              ));
            end
            share_count <= (share_count == '1) ? share_count : share_count + 1'b1;
          end
          step <= STEP_DECIDE;
        end

        // Change the reference lane when the other lane is better by 3 dB
        STEP_DECIDE: begin
          if (change) begin
            cover_switch <= 1'b1;
            step <= STEP_ANGLE;
          end else begin
            step <= STEP_UNIT_RECIP;
          end
        end
        STEP_ANGLE: begin
          held_exponent <= recip_e;
          step <= STEP_WAIT;
          after_wait <= STEP_ANGLE_TAKE;
        end
        STEP_ANGLE_TAKE: begin
          pending <= 1'b1;
          delta <= angle[0] - angle[1];
          step <= STEP_UNIT_RECIP;
        end

        // Unit phasor of the reference lane
        STEP_UNIT_RECIP: step <= STEP_UNIT;
        STEP_UNIT: begin
          held_exponent <= recip_e;
          sum_mantissa <= recip_m[1];
          sum_exponent <= recip_e[1];
          step <= STEP_WAIT;
          after_wait <= STEP_UNIT_TAKE;
        end
        STEP_UNIT_TAKE: begin
          if (mag[reference_lane] >= MAG_W'(ESTIMATE_MIN << ESTIMATE_FRACTION)) begin
            unit[0] <= UNIT_W'(product[0] >>> held_exponent[0]);
            unit[1] <= UNIT_W'(product[1] >>> held_exponent[0]);
          end else begin
            unit[0] <= UNIT_ONE;
            unit[1] <= '0;
          end
          step <= STEP_CONJ0;
        end

        // Weights conj(h) u / variance for the next symbol
        STEP_CONJ0: begin
          step <= STEP_WAIT;
          after_wait <= STEP_CONJ0_TAKE;
        end
        STEP_CONJ0_TAKE, STEP_CONJ1_TAKE: begin
          conj[step==STEP_CONJ1_TAKE][0] <= CONJ_W'((product[0] + product[1]) >>> 15);
          conj[step==STEP_CONJ1_TAKE][1] <= CONJ_W'((product[2] - product[3]) >>> 15);
          step <= (step == STEP_CONJ0_TAKE) ? STEP_CONJ1 : STEP_WEIGHT;
        end
        STEP_CONJ1: begin
          step <= STEP_WAIT;
          after_wait <= STEP_CONJ1_TAKE;
        end
        STEP_WEIGHT: begin
          step <= STEP_WAIT;
          after_wait <= STEP_WEIGHT_TAKE;
        end
        STEP_WEIGHT_TAKE: begin
          for (int lane = 0; lane < 2; lane++) begin
            weight_raw[lane][0] <= WEIGHT_W'(product[2*lane] >>> 16);
            weight_raw[lane][1] <= WEIGHT_W'(product[2*lane+1] >>> 16);
          end
          step <= STEP_NORMALISE;
        end

        // Divide the weights by S0 + S1, so the combined symbol keeps one amplitude
        STEP_NORMALISE: begin
          step <= STEP_WAIT;
          after_wait <= STEP_NORMALISE_TAKE;
        end
        STEP_NORMALISE_TAKE: begin
          result.weight0_i <= weighted[0] ?
              WEIGHT_W'((product[0] >>> 15) >>> (lane_offset[0] - common_offset)) : '0;
          result.weight0_q <= weighted[0] ?
              WEIGHT_W'((product[1] >>> 15) >>> (lane_offset[0] - common_offset)) : '0;
          result.weight1_i <= weighted[1] ?
              WEIGHT_W'((product[2] >>> 15) >>> (lane_offset[1] - common_offset)) : '0;
          result.weight1_q <= weighted[1] ?
              WEIGHT_W'((product[3] >>> 15) >>> (lane_offset[1] - common_offset)) : '0;
          result.offset <= common_offset;
          result.amplitude <= AMP_W'(1 << UNIT_LOG2);
          result.combining <= weighted[0] || weighted[1];
          result.rotate <= pending;
          result.delta <= delta;
          step <= STEP_SHARE;
        end

        // B share, rounded, from the reciprocal of S0 + S1
        STEP_SHARE: begin
          held_exponent <= recip_e;
          step <= STEP_WAIT;
          after_wait <= STEP_SHARE_TAKE;
        end
        STEP_SHARE_TAKE: begin
          logic [MUL_P_W+8:0] scaled;
          logic [MUL_P_W+8:0] share;
          scaled = {MUL_P_W'(product[0]), 8'd0} + ((MUL_P_W + 9)'(1) << (held_exponent[0] + 14));
          share  = scaled >> (held_exponent[0] + 15);
          if (!weighted[1]) begin
            result.b_share <= '0;
          end else if (!weighted[0] || share > 255) begin
            result.b_share <= 8'd255;
          end else begin
            result.b_share <= SHARE_W'(share);
          end
          step <= STEP_WRITE;
        end

        STEP_WRITE: begin
          if (!write_blocked) begin
            step <= STEP_IDLE;
          end
        end

        STEP_WAIT: step <= STEP_WAIT_PRODUCT;
        STEP_WAIT_PRODUCT: step <= after_wait;

        default: step <= STEP_IDLE;
      endcase
    end
  end

endmodule

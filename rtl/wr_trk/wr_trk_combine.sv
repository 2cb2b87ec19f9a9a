// Maximal-ratio lane combiner

module wr_trk_combine
  import wr_pkg::*;
  import wr_trk_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           entry_valid,
    input  combine_entry_t                 entry,
    output logic                           entry_ready,
    input  logic                           read_enable,
    input  logic           [CHANNEL_W-1:0] read_channel,
    output weights_t                       read_word,
    output logic                           busy,
    output logic                           cover_both_weighted,
    output logic                           cover_switch,
    output logic                           cover_absent,
    output logic                           cover_below_minimum
);

  localparam int unsigned MUL_A_W = 51;
  localparam int unsigned MUL_B_W = 26;
  localparam int unsigned MUL_P_W = MUL_A_W + MUL_B_W;
  localparam int unsigned RECIP_W = 48;
  localparam int unsigned RECIP_EXP_W = 6;
  localparam int unsigned RAW_W = ESTIMATE_W - ESTIMATE_FRACTION;
  localparam int unsigned ERROR_W_RAW = 25;
  localparam int unsigned SQUARE_W = 2 * RAW_W;
  localparam int unsigned NORMAL_W = 17;
  localparam int unsigned CONJ_W = 18;
  localparam int unsigned ENTRY_W = $bits(combine_entry_t);
  localparam int unsigned QUEUE_COUNT_W = $clog2(NUM_CHANNELS + 1);
  localparam int unsigned MAG_W = ESTIMATE_W + 1;
  localparam logic [VARIANCE_W_EST-1:0] VARIANCE_MAX = '1;
  localparam logic [ERROR_SQUARE_W-1:0] ERROR_SQUARE_MAX = '1;
  localparam logic signed [UNIT_W-1:0] UNIT_ONE = UNIT_W'(1 << 15);
  localparam logic signed [MUL_P_W-1:0] ESTIMATE_HIGH = (MUL_P_W'(1) <<< (ESTIMATE_W - 1)) - 1;
  localparam logic signed [MUL_P_W-1:0] ESTIMATE_LOW = -(MUL_P_W'(1) <<< (ESTIMATE_W - 1));

  typedef enum logic [5:0] {
    STEP_IDLE,
    STEP_LOAD,
    STEP_GAIN,
    STEP_GAIN_TAKE,
    STEP_POWER,
    STEP_POWER_TAKE,
    STEP_ERROR,
    STEP_ERROR_TAKE,
    STEP_UPDATE,
    STEP_ROTATE0,
    STEP_ROTATE0_TAKE,
    STEP_ROTATE1,
    STEP_ROTATE1_TAKE,
    STEP_SQUARE,
    STEP_SQUARE_TAKE,
    STEP_SNR,
    STEP_SNR_TAKE,
    STEP_AVERAGE,
    STEP_DECIDE,
    STEP_ANGLE,
    STEP_ANGLE_TAKE,
    STEP_UNIT_RECIP,
    STEP_UNIT,
    STEP_UNIT_TAKE,
    STEP_CONJ0,
    STEP_CONJ0_TAKE,
    STEP_CONJ1,
    STEP_CONJ1_TAKE,
    STEP_WEIGHT,
    STEP_WEIGHT_TAKE,
    STEP_SHARE,
    STEP_SHARE_TAKE,
    STEP_WRITE,
    STEP_WAIT
  } step_e;

  step_e                                 step;
  step_e                                 after_wait;

  // Queue and memories
  // verilator lint_off UNUSEDSIGNAL
  // The queue cannot fill, which the checker asserts, and the write ports never read.
  logic                                  queue_valid;
  logic                                  queue_pop;
  combine_entry_t                        queue_head;
  logic           [   QUEUE_COUNT_W-1:0] queue_count;
  estimates_t                            estimates_read;
  estimates_t                            estimates_unused;
  weights_t                              weights_unused;
  // verilator lint_on UNUSEDSIGNAL
  logic                                  write_enable;
  logic                                  write_blocked;

  // Working state of one update
  combine_entry_t                        work;
  logic signed    [      ESTIMATE_W-1:0] h                [2] [2];
  logic           [  VARIANCE_W_EST-1:0] variance         [2];
  logic           [ESTIMATE_COUNT_W-1:0] count            [2];
  logic           [          GAIN_W-1:0] lane_gain        [2];
  logic                                  reference_lane;
  logic                                  stale1;
  logic                                  pending;
  logic           [         ANGLE_W-1:0] delta;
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
  logic signed    [         MUL_A_W-1:0] mul_a            [4];
  logic signed    [         MUL_B_W-1:0] mul_b            [4];
  logic signed    [         MUL_P_W-1:0] product          [4];
  logic           [         RECIP_W-1:0] recip_value      [2];
  logic           [                15:0] recip_m          [2];
  logic           [     RECIP_EXP_W-1:0] recip_e          [2];
  logic signed    [            GAIN_W:0] gain_delta       [2];
  logic           [                 5:0] ratio_index      [2];
  logic           [                15:0] ratio            [2];
  logic           [                16:0] power            [2];
  logic signed    [      ESTIMATE_W+1:0] target           [2] [2];
  logic signed    [     ERROR_W_RAW-1:0] error_raw        [2] [2];
  logic                                  present          [2];
  logic                                  above_minimum    [2];
  logic                                  weighted         [2];
  logic                                  other;
  logic                                  change;
  logic signed    [                15:0] cosine;
  logic signed    [                15:0] sine;
  logic           [                15:0] cosine_base;
  logic           [                15:0] sine_base;
  logic           [     RECIP_EXP_W-1:0] normal_shift     [2];
  logic signed    [        NORMAL_W-1:0] normal           [2] [2];
  logic           [                 8:0] arctan_index     [2];
  logic           [                 7:0] arctan_value     [2];
  logic           [         ANGLE_W-1:0] angle            [2];
  logic           [           MAG_W-1:0] angle_high       [2];
  logic           [        OFFSET_W-1:0] lane_offset      [2];
  logic           [        OFFSET_W-1:0] common_offset;
  logic           [           AMP_W-1:0] amplitude;
  logic           [           MAG_W-1:0] angle_low        [2];
  logic           [         RECIP_W-1:0] noise_floor      [2];

  // Position of the leading one, zero for zero
  function automatic logic [RECIP_EXP_W-1:0] leading_one(input logic [MAG_W-1:0] value);
    leading_one = '0;
    for (int bit_index = 0; bit_index < MAG_W; bit_index++) begin
      if (value[bit_index]) begin
        leading_one = RECIP_EXP_W'(bit_index);
      end
    end
  endfunction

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
      .WIDTH(ENTRY_W),
      .DEPTH(NUM_CHANNELS)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (entry_valid),
      .in_ready (entry_ready),
      .in_data  (entry),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_head),
      .count    (queue_count)
  );

  assign queue_pop = (step == STEP_IDLE) && queue_valid;
  assign busy = (step != STEP_IDLE) || queue_valid;

  wr_ram_2p #(
      .WIDTH(ESTIMATES_W),
      .DEPTH(NUM_CHANNELS)
  ) u_estimates_ram (
      .clk(clk),
      .a_en(queue_pop),
      .a_we(1'b0),
      .a_addr(queue_head.channel),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata(estimates_read),
      .b_en(write_enable),
      .b_we(1'b1),
      .b_addr(work.channel),
      .b_wdata({
        h[0][0],
        h[0][1],
        h[1][0],
        h[1][1],
        variance[0],
        variance[1],
        count[0],
        count[1],
        lane_gain[0],
        lane_gain[1],
        reference_lane,
        stale1,
        pending,
        delta,
        snr_average[0],
        snr_average[1],
        share_count
      }),
      .b_wmask('1),
      .b_rdata(estimates_unused)
  );

  // The tracker reads a channel's word on port A, so hold a write to the word it reads
  assign write_blocked = read_enable && (read_channel == work.channel);
  assign write_enable  = (step == STEP_WRITE) && !write_blocked;

  wr_ram_2p #(
      .WIDTH(WEIGHTS_W),
      .DEPTH(NUM_CHANNELS)
  ) u_weights_ram (
      .clk    (clk),
      .a_en   (read_enable),
      .a_we   (1'b0),
      .a_addr (read_channel),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata(read_word),
      .b_en   (write_enable),
      .b_we   (1'b1),
      .b_addr (work.channel),
      .b_wdata(result),
      .b_wmask('1),
      .b_rdata(weights_unused)
  );

  // Multipliers and reciprocals shared by the steps
  for (genvar index = 0; index < 4; index++) begin : g_mult
    wr_mult #(
        .A_W(MUL_A_W),
        .B_W(MUL_B_W)
    ) u_mult (
        .clk    (clk),
        .a      (mul_a[index]),
        .b      (mul_b[index]),
        .product(product[index])
    );
  end

  for (genvar index = 0; index < 2; index++) begin : g_recip
    wr_trk_recip #(
        .VALUE_W   (RECIP_W),
        .EXPONENT_W(RECIP_EXP_W)
    ) u_recip (
        .clk     (clk),
        .value   (recip_value[index]),
        .mantissa(recip_m[index]),
        .exponent(recip_e[index])
    );

    wr_trk_gain_rom u_ratio_rom (
        .index(ratio_index[index]),
        .value(ratio[index])
    );

    wr_trk_power_rom u_power_rom (
        .index(ratio_index[index]),
        .value(power[index])
    );

    wr_trk_arctan_rom u_arctan_rom (
        .index(arctan_index[index]),
        .value(arctan_value[index])
    );
  end

  wr_trk_cosine_rom u_cosine_rom (
      .index({1'b0, delta[7:0]}),
      .value(cosine_base)
  );

  wr_trk_cosine_rom u_sine_rom (
      .index(9'd256 - {1'b0, delta[7:0]}),
      .value(sine_base)
  );

  // Gain change of each lane since its estimates, at most 16 steps an update
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic signed [GAIN_W+1:0] difference;
      difference = $signed({2'b00, (lane == 0) ? work.gain0 : work.gain1}) -
          $signed({2'b00, lane_gain[lane]});
      if (difference > 16) begin
        gain_delta[lane] = (GAIN_W + 1)'(16);
      end else if (difference < -16) begin
        gain_delta[lane] = -(GAIN_W + 1)'(16);
      end else begin
        gain_delta[lane] = (GAIN_W + 1)'(difference);
      end
      ratio_index[lane] = 6'(gain_delta[lane] + 16);
    end
  end

  // Decision-directed target and its error in prompt units
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic signed [PROMPT_W:0] prompt[2];
      logic signed [ESTIMATE_W+1:0] error;
      logic signed [PROMPT_W:0] signed_prompt;
      prompt[0] = (lane == 0) ? (PROMPT_W + 1)'(work.prompt0_i) : (PROMPT_W + 1)'(work.prompt1_i);
      prompt[1] = (lane == 0) ? (PROMPT_W + 1)'(work.prompt0_q) : (PROMPT_W + 1)'(work.prompt1_q);
      for (int rail = 0; rail < 2; rail++) begin
        signed_prompt = work.negative ? -prompt[rail] : prompt[rail];
        target[lane][rail] = (ESTIMATE_W + 2)'(signed_prompt) <<< ESTIMATE_FRACTION;
        error = target[lane][rail] - (ESTIMATE_W + 2)'(h[lane][rail]);
        error_raw[lane][rail] = ERROR_W_RAW'(error >>> ESTIMATE_FRACTION);
      end
    end
  end

  // Weigh a lane once it has enough symbols and its estimates pass the minimums
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      present[lane] = (count[lane] >= ESTIMATE_COUNT_W'(ESTIMATE_HOLD)) && !(lane == 1 && stale1);
      above_minimum[lane] = (mag[lane] >= MAG_W'(ESTIMATE_MIN << ESTIMATE_FRACTION)) &&
          (variance[lane] >= VARIANCE_W_EST'(VARIANCE_MIN << VARIANCE_FRACTION));
      weighted[lane] = present[lane] && above_minimum[lane];
      normal_shift[lane] = (leading_one(mag[lane]) > 15) ? leading_one(mag[lane]) - 15 : '0;
      normal[lane][0] = NORMAL_W'(h[lane][0] >>> normal_shift[lane]);
      normal[lane][1] = NORMAL_W'(h[lane][1] >>> normal_shift[lane]);
    end
    other = !reference_lane;
    change = weighted[other] &&
        (!weighted[reference_lane] || ({1'b0, snr[other]} > {snr[reference_lane], 1'b0}));
  end

  // Rotation by the reference lane change, from the quarter-wave table
  always_comb begin
    case (delta[9:8])
      2'd0: begin
        cosine = $signed(cosine_base);
        sine   = $signed(sine_base);
      end
      2'd1: begin
        cosine = -$signed(sine_base);
        sine   = $signed(cosine_base);
      end
      2'd2: begin
        cosine = -$signed(cosine_base);
        sine   = -$signed(sine_base);
      end
      default: begin
        cosine = $signed(sine_base);
        sine   = -$signed(cosine_base);
      end
    endcase
  end

  // Feed the multipliers and reciprocals for the step
  always_comb begin
    for (int index = 0; index < 4; index++) begin
      mul_a[index] = '0;
      mul_b[index] = '0;
    end
    recip_value[0] = '0;
    recip_value[1] = '0;

    case (step)
      STEP_GAIN: begin
        mul_a[0] = MUL_A_W'(h[0][0]);
        mul_a[1] = MUL_A_W'(h[0][1]);
        mul_a[2] = MUL_A_W'(h[1][0]);
        mul_a[3] = MUL_A_W'(h[1][1]);
        mul_b[0] = MUL_B_W'({1'b0, ratio[0]});
        mul_b[1] = MUL_B_W'({1'b0, ratio[0]});
        mul_b[2] = MUL_B_W'({1'b0, ratio[1]});
        mul_b[3] = MUL_B_W'({1'b0, ratio[1]});
      end
      STEP_POWER: begin
        mul_a[0] = MUL_A_W'({1'b0, variance[0]});
        mul_a[1] = MUL_A_W'({1'b0, variance[1]});
        mul_b[0] = MUL_B_W'({1'b0, power[0]});
        mul_b[1] = MUL_B_W'({1'b0, power[1]});
      end
      STEP_ERROR: begin
        mul_a[0] = MUL_A_W'(error_raw[0][0]);
        mul_a[1] = MUL_A_W'(error_raw[0][1]);
        mul_a[2] = MUL_A_W'(error_raw[1][0]);
        mul_a[3] = MUL_A_W'(error_raw[1][1]);
        mul_b[0] = MUL_B_W'(error_raw[0][0]);
        mul_b[1] = MUL_B_W'(error_raw[0][1]);
        mul_b[2] = MUL_B_W'(error_raw[1][0]);
        mul_b[3] = MUL_B_W'(error_raw[1][1]);
      end
      STEP_ROTATE0, STEP_ROTATE1: begin
        mul_a[0] = MUL_A_W'(h[step==STEP_ROTATE1][0]);
        mul_a[1] = MUL_A_W'(h[step==STEP_ROTATE1][1]);
        mul_a[2] = MUL_A_W'(h[step==STEP_ROTATE1][1]);
        mul_a[3] = MUL_A_W'(h[step==STEP_ROTATE1][0]);
        mul_b[0] = MUL_B_W'(cosine);
        mul_b[1] = MUL_B_W'(sine);
        mul_b[2] = MUL_B_W'(cosine);
        mul_b[3] = MUL_B_W'(sine);
      end
      STEP_SQUARE: begin
        for (int lane = 0; lane < 2; lane++) begin
          for (int rail = 0; rail < 2; rail++) begin
            mul_a[2*lane+rail] = MUL_A_W'(h[lane][rail] >>> ESTIMATE_FRACTION);
            mul_b[2*lane+rail] = MUL_B_W'(h[lane][rail] >>> ESTIMATE_FRACTION);
          end
        end
      end
      STEP_SQUARE_TAKE: recip_value = noise_floor;
      STEP_SNR: begin
        mul_a[0] = MUL_A_W'({1'b0, square[0]});
        mul_a[1] = MUL_A_W'({1'b0, square[1]});
        mul_b[0] = MUL_B_W'({1'b0, recip_m[0]});
        mul_b[1] = MUL_B_W'({1'b0, recip_m[1]});
      end
      STEP_DECIDE: begin
        recip_value[0] = RECIP_W'(angle_high[0]);
        recip_value[1] = RECIP_W'(angle_high[1]);
      end
      STEP_ANGLE: begin
        mul_a[0] = MUL_A_W'(angle_low[0]);
        mul_a[1] = MUL_A_W'(angle_low[1]);
        mul_b[0] = MUL_B_W'({1'b0, recip_m[0]});
        mul_b[1] = MUL_B_W'({1'b0, recip_m[1]});
      end
      STEP_UNIT_RECIP: recip_value[0] = RECIP_W'(mag[reference_lane]);
      STEP_UNIT: begin
        mul_a[0] = MUL_A_W'(h[reference_lane][0]);
        mul_a[1] = MUL_A_W'(h[reference_lane][1]);
        mul_b[0] = MUL_B_W'({1'b0, recip_m[0]});
        mul_b[1] = MUL_B_W'({1'b0, recip_m[0]});
      end
      STEP_CONJ0, STEP_CONJ1: begin
        mul_a[0] = MUL_A_W'(normal[step==STEP_CONJ1][0]);
        mul_a[1] = MUL_A_W'(normal[step==STEP_CONJ1][1]);
        mul_a[2] = MUL_A_W'(normal[step==STEP_CONJ1][0]);
        mul_a[3] = MUL_A_W'(normal[step==STEP_CONJ1][1]);
        mul_b[0] = MUL_B_W'(unit[0]);
        mul_b[1] = MUL_B_W'(unit[1]);
        mul_b[2] = MUL_B_W'(unit[1]);
        mul_b[3] = MUL_B_W'(unit[0]);
      end
      STEP_WEIGHT: begin
        mul_a[0] = MUL_A_W'(conj[0][0]);
        mul_a[1] = MUL_A_W'(conj[0][1]);
        mul_a[2] = MUL_A_W'(conj[1][0]);
        mul_a[3] = MUL_A_W'(conj[1][1]);
        mul_b[0] = MUL_B_W'({1'b0, recip_mantissa[0]});
        mul_b[1] = MUL_B_W'({1'b0, recip_mantissa[0]});
        mul_b[2] = MUL_B_W'({1'b0, recip_mantissa[1]});
        mul_b[3] = MUL_B_W'({1'b0, recip_mantissa[1]});
      end
      STEP_WEIGHT_TAKE: recip_value[0] = RECIP_W'(snr_average[0]) + RECIP_W'(snr_average[1]);
      STEP_SHARE: begin
        mul_a[0] = MUL_A_W'({1'b0, snr_average[1]});
        mul_b[0] = MUL_B_W'({1'b0, recip_m[0]});
      end
      default: ;
    endcase
  end

  // Weigh a new S by about 1 / (count + 1), and by no less than 1/1,024
  always_comb begin
    logic [RECIP_EXP_W-1:0] position;
    position = leading_one(MAG_W'(share_count) + 1'b1);
    share_shift = (position > RECIP_EXP_W'(SHARE_SHIFT_MAX)) ? 4'(SHARE_SHIFT_MAX) : 4'(position);
  end

  // Offset of each weight, and the larger weight's offset for both
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic signed [RECIP_EXP_W+1:0] offset;
      offset = $signed({2'b00, recip_exponent[lane]}) - $signed({2'b00, normal_shift[lane]}) +
          (RECIP_EXP_W + 2)'(WEIGHT_OFFSET);
      if (!weighted[lane] || offset > 63) begin
        lane_offset[lane] = '1;
      end else if (offset < 0) begin
        lane_offset[lane] = '0;
      end else begin
        lane_offset[lane] = OFFSET_W'(offset);
      end
    end
    common_offset = (lane_offset[0] < lane_offset[1]) ? lane_offset[0] : lane_offset[1];
    amplitude = AMP_W'(((SNR_W + 1)'(snr[0]) + (SNR_W + 1)'(snr[1])) >> 1);
  end

  // Limit S to 2^12, so a clean lane cannot overflow the combined symbol
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic [SQUARE_W-1:0] lane_square;
      logic [ RECIP_W-1:0] noise;
      logic [ RECIP_W-1:0] floor_value;
      lane_square = SQUARE_W'(product[2*lane]) + SQUARE_W'(product[2*lane+1]);
      noise = RECIP_W'(variance[lane] >> VARIANCE_FRACTION);
      floor_value = RECIP_W'(lane_square >> SNR_MAX_LOG2);
      noise_floor[lane] = (noise > floor_value) ? noise : floor_value;
    end
  end

  // Angle of the other lane (0) and of the reference (1), first from the octant's ratio
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic chosen;
      logic [MAG_W-1:0] x;
      logic [MAG_W-1:0] y;
      logic [MUL_P_W-1:0] ratio_value;
      logic [ANGLE_W-1:0] first;
      chosen = (lane == 0) ? other : reference_lane;
      x = MAG_W'(h[chosen][0] < 0 ? -MAG_W'(h[chosen][0]) : MAG_W'(h[chosen][0]));
      y = MAG_W'(h[chosen][1] < 0 ? -MAG_W'(h[chosen][1]) : MAG_W'(h[chosen][1]));
      angle_high[lane] = (x > y) ? x : y;
      angle_low[lane] = (x > y) ? y : x;
      ratio_value = MUL_P_W'(product[lane]) >> (held_exponent[lane] + 7);
      arctan_index[lane] = (ratio_value > 256) ? 9'd256 : 9'(ratio_value);
      first = (y > x) ? ANGLE_W'(256) - ANGLE_W'(arctan_value[lane]) : ANGLE_W'(arctan_value[lane]);
      if (mag[chosen] < MAG_W'(ESTIMATE_MIN << ESTIMATE_FRACTION)) begin
        angle[lane] = '0;
      end else if (h[chosen][0] >= 0 && h[chosen][1] >= 0) begin
        angle[lane] = first;
      end else if (h[chosen][1] >= 0) begin
        angle[lane] = ANGLE_W'(512) - first;
      end else if (h[chosen][0] < 0) begin
        angle[lane] = ANGLE_W'(512) + first;
      end else begin
        angle[lane] = -first;
      end
    end
  end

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
            step <= STEP_LOAD;
          end
        end

        // Restart on a burst's first symbol, and lane 1 when it returns
        STEP_LOAD: begin
          estimates_t loaded;
          loaded = estimates_read;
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
          step <= STEP_GAIN;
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
            variance_shift = span_shift((ESTIMATE_COUNT_W + 1)'(count[lane]), work.span);
            estimate_shift = span_shift((ESTIMATE_COUNT_W + 1)'(count[lane]) + 1'b1, work.span);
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
                h[lane][0] <= ESTIMATE_W'(average(
                    (VARIANCE_W_EST + 2)'(h[lane][0]),
                    (VARIANCE_W_EST + 2)'(target[lane][0]),
                    estimate_shift
                ));
                h[lane][1] <= ESTIMATE_W'(average(
                    (VARIANCE_W_EST + 2)'(h[lane][1]),
                    (VARIANCE_W_EST + 2)'(target[lane][1]),
                    estimate_shift
                ));
              end
              count[lane] <= (count[lane] == '1) ? count[lane] : count[lane] + 1'b1;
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
          result.weight0_i <= weighted[0] ?
              WEIGHT_W'((product[0] >>> 16) >>> (lane_offset[0] - common_offset)) : '0;
          result.weight0_q <= weighted[0] ?
              WEIGHT_W'((product[1] >>> 16) >>> (lane_offset[0] - common_offset)) : '0;
          result.weight1_i <= weighted[1] ?
              WEIGHT_W'((product[2] >>> 16) >>> (lane_offset[1] - common_offset)) : '0;
          result.weight1_q <= weighted[1] ?
              WEIGHT_W'((product[3] >>> 16) >>> (lane_offset[1] - common_offset)) : '0;
          result.offset <= common_offset;
          result.amplitude <= (amplitude == '0) ? AMP_W'(1) : amplitude;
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

        STEP_WAIT: step <= after_wait;

        default: step <= STEP_IDLE;
      endcase
    end
  end

endmodule

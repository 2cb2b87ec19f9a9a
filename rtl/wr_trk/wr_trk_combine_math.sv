// Combiner multipliers and operand selection

module wr_trk_combine_math
  import wr_pkg::*;
  import wr_trk_pkg::*;
(
    input  logic                                  clk,
    input  combine_step_e                         step,
    input  logic                                  negative,
    input  logic signed   [         PROMPT_W-1:0] prompt        [2][2],
    input  logic          [           GAIN_W-1:0] prompt_gain   [2],
    input  logic signed   [       ESTIMATE_W-1:0] h             [2][2],
    input  logic          [   VARIANCE_W_EST-1:0] variance      [2],
    input  logic          [ ESTIMATE_COUNT_W-1:0] count         [2],
    input  logic          [           GAIN_W-1:0] lane_gain     [2],
    input  logic                                  reference_lane,
    input  logic                                  stale1,
    input  logic          [          ANGLE_W-1:0] delta,
    input  logic          [          ANGLE_W-1:0] lane_angle    [2],
    input  logic signed   [     ESTIMATE_W:0]     increment     [2][2],
    input  logic signed   [   ESTIMATE_W+3:0]     projection    [2],
    input  logic          [ COMBINE_SQUARE_W-1:0] square        [2],
    input  logic          [    COMBINE_MAG_W-1:0] mag           [2],
    input  logic          [            SNR_W-1:0] snr           [2],
    input  logic          [  SHARE_AVERAGE_W-1:0] snr_average   [2],
    input  logic          [    SHARE_COUNT_W-1:0] share_count,
    input  logic          [                 15:0] recip_mantissa[2],
    input  logic          [    COMBINE_EXP_W-1:0] recip_exponent[2],
    input  logic          [    COMBINE_EXP_W-1:0] held_exponent [2],
    input  logic          [                 15:0] sum_mantissa,
    input  logic          [    COMBINE_EXP_W-1:0] sum_exponent,
    input  logic signed   [           UNIT_W-1:0] unit          [2],
    input  logic signed   [   COMBINE_CONJ_W-1:0] conj          [2][2],
    input  logic signed   [         WEIGHT_W-1:0] weight_raw    [2][2],
    output logic signed   [COMBINE_PRODUCT_W-1:0] product       [4],
    output logic          [                 15:0] recip_m       [2],
    output logic          [    COMBINE_EXP_W-1:0] recip_e       [2],
    output logic signed   [             GAIN_W:0] gain_delta    [2],
    output logic signed   [       ESTIMATE_W+1:0] target        [2][2],
    output logic                                  present       [2],
    output logic                                  above_minimum [2],
    output logic                                  weighted      [2],
    output logic                                  change,
    output logic          [                  3:0] share_shift,
    output logic          [         OFFSET_W-1:0] lane_offset   [2],
    output logic          [         OFFSET_W-1:0] common_offset,
    output logic          [          ANGLE_W-1:0] angle         [2]
);

  localparam int unsigned MUL_A_W = COMBINE_MUL_A_W;
  localparam int unsigned MUL_B_W = COMBINE_MUL_B_W;
  localparam int unsigned MUL_P_W = COMBINE_PRODUCT_W;
  localparam int unsigned RECIP_W = COMBINE_RECIP_W;
  localparam int unsigned RECIP_EXP_W = COMBINE_EXP_W;
  localparam int unsigned MAG_W = COMBINE_MAG_W;
  localparam int unsigned ERROR_W_RAW = COMBINE_ERROR_W;
  localparam int unsigned SQUARE_W = COMBINE_SQUARE_W;
  localparam int unsigned NORMAL_W = COMBINE_NORMAL_W;

  logic signed [    MUL_A_W-1:0] mul_a       [4];
  logic signed [    MUL_B_W-1:0] mul_b       [4];
  logic signed [    MUL_A_W-1:0] operand_a   [4];
  logic signed [    MUL_B_W-1:0] operand_b   [4];
  logic        [    RECIP_W-1:0] recip_value [2];
  logic        [            5:0] ratio_index [2];
  logic        [           15:0] ratio       [2];
  logic        [           16:0] power       [2];
  logic signed [ERROR_W_RAW-1:0] error_raw   [2] [2];
  logic                          other;
  logic signed [           15:0] cosine;
  logic signed [           15:0] sine;
  logic        [           15:0] cosine_base;
  logic        [           15:0] sine_base;
  logic        [RECIP_EXP_W-1:0] normal_shift[2];
  logic signed [   NORMAL_W-1:0] normal      [2] [2];
  logic        [            8:0] arctan_index[2];
  logic        [            7:0] arctan_value[2];
  logic        [      MAG_W-1:0] angle_high  [2];
  logic        [      MAG_W-1:0] angle_low   [2];
  logic        [    RECIP_W-1:0] noise_floor [2];
  logic        [           15:0] phasor_cosine_base[2];
  logic        [           15:0] phasor_sine_base  [2];
  logic signed [           15:0] phasor_cosine     [2];
  logic signed [           15:0] phasor_sine       [2];

  // Multipliers and reciprocals shared by the steps. The operands are registered first, which keeps
  // the steps' operand selection out of the multipliers' first stage.
  always_ff @(posedge clk) begin
    if (step != STEP_IDLE) begin
      operand_a <= mul_a;
      operand_b <= mul_b;
    end
  end

  for (genvar index = 0; index < 4; index++) begin : g_mult
    wr_mult #(
        .A_W(MUL_A_W),
        .B_W(MUL_B_W)
    ) u_mult (
        .clk    (clk),
        .a      (operand_a[index]),
        .b      (operand_b[index]),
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

  // Unit phasor of each lane's estimate, for the part of a step along the estimate
  for (genvar lane = 0; lane < 2; lane++) begin : g_phasor
    wr_trk_cosine_rom u_cosine_rom (
        .index({1'b0, lane_angle[lane][7:0]}),
        .value(phasor_cosine_base[lane])
    );

    wr_trk_cosine_rom u_sine_rom (
        .index(9'd256 - {1'b0, lane_angle[lane][7:0]}),
        .value(phasor_sine_base[lane])
    );

    always_comb begin
      case (lane_angle[lane][9:8])
        2'd0: begin
          phasor_cosine[lane] = $signed(phasor_cosine_base[lane]);
          phasor_sine[lane]   = $signed(phasor_sine_base[lane]);
        end
        2'd1: begin
          phasor_cosine[lane] = -$signed(phasor_sine_base[lane]);
          phasor_sine[lane]   = $signed(phasor_cosine_base[lane]);
        end
        2'd2: begin
          phasor_cosine[lane] = -$signed(phasor_cosine_base[lane]);
          phasor_sine[lane]   = -$signed(phasor_sine_base[lane]);
        end
        default: begin
          phasor_cosine[lane] = $signed(phasor_sine_base[lane]);
          phasor_sine[lane]   = -$signed(phasor_cosine_base[lane]);
        end
      endcase
    end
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
      difference = $signed({2'b00, prompt_gain[lane]}) - $signed({2'b00, lane_gain[lane]});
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
      logic signed [PROMPT_W:0] prompt_signed[2];
      logic signed [ESTIMATE_W+1:0] error;
      logic signed [PROMPT_W:0] signed_prompt;
      prompt_signed[0] = (PROMPT_W + 1)'(prompt[lane][0]);
      prompt_signed[1] = (PROMPT_W + 1)'(prompt[lane][1]);
      for (int rail = 0; rail < 2; rail++) begin
        signed_prompt = negative ? -prompt_signed[rail] : prompt_signed[rail];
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
      STEP_DECIDE, STEP_PHASOR_RECIP: begin
        recip_value[0] = RECIP_W'(angle_high[0]);
        recip_value[1] = RECIP_W'(angle_high[1]);
      end
      STEP_PROJECT: begin
        for (int lane = 0; lane < 2; lane++) begin
          mul_a[2*lane]   = MUL_A_W'(increment[lane][0]);
          mul_a[2*lane+1] = MUL_A_W'(increment[lane][1]);
          mul_b[2*lane]   = MUL_B_W'(phasor_cosine[lane]);
          mul_b[2*lane+1] = MUL_B_W'(phasor_sine[lane]);
        end
      end
      STEP_PULL: begin
        for (int lane = 0; lane < 2; lane++) begin
          mul_a[2*lane]   = MUL_A_W'(projection[lane]);
          mul_a[2*lane+1] = MUL_A_W'(projection[lane]);
          mul_b[2*lane]   = MUL_B_W'(phasor_cosine[lane]);
          mul_b[2*lane+1] = MUL_B_W'(phasor_sine[lane]);
        end
      end
      STEP_ANGLE, STEP_PHASOR: begin
        mul_a[0] = MUL_A_W'(angle_low[0]);
        mul_a[1] = MUL_A_W'(angle_low[1]);
        mul_b[0] = MUL_B_W'({1'b0, recip_m[0]});
        mul_b[1] = MUL_B_W'({1'b0, recip_m[1]});
      end
      STEP_UNIT_RECIP: begin
        recip_value[0] = RECIP_W'(mag[reference_lane]);
        recip_value[1] = RECIP_W'(snr[0]) + RECIP_W'(snr[1]);
      end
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
      STEP_NORMALISE: begin
        mul_a[0] = MUL_A_W'(weight_raw[0][0]);
        mul_a[1] = MUL_A_W'(weight_raw[0][1]);
        mul_a[2] = MUL_A_W'(weight_raw[1][0]);
        mul_a[3] = MUL_A_W'(weight_raw[1][1]);
        for (int index = 0; index < 4; index++) begin
          mul_b[index] = MUL_B_W'({1'b0, sum_mantissa});
        end
      end
      STEP_NORMALISE_TAKE: recip_value[0] = RECIP_W'(snr_average[0]) + RECIP_W'(snr_average[1]);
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
      offset = $signed({2'b00, recip_exponent[lane]}) + $signed({2'b00, sum_exponent}) -
          $signed({2'b00, normal_shift[lane]}) - (RECIP_EXP_W + 2)'(WEIGHT_OFFSET);
      if (!weighted[lane] || offset > 63) begin
        lane_offset[lane] = '1;
      end else if (offset < 0) begin
        lane_offset[lane] = '0;
      end else begin
        lane_offset[lane] = OFFSET_W'(offset);
      end
    end
    common_offset = (lane_offset[0] < lane_offset[1]) ? lane_offset[0] : lane_offset[1];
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

endmodule

// Noise-floor weighting of a combined window

module wr_fft_weight
  import wr_pkg::*;
  import wr_fft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Floors from the sum pass
    input  logic                                 start,
    input  logic [  LANES-1:0]                   lane_active,
    input  logic [  SUM_W-1:0]                   lane_sum     [LANES],
    input  logic [  EXP_W-1:0]                   lane_exponent[LANES],
    input  logic [COUNT_W-1:0]                   range_count,
    output logic                                 done,
    output logic [  LANES-1:0]                   lane_weighted,

    // Floors without the peak bins, after the second pass
    input  logic                                 levels_start,
    input  logic [  SUM_W-1:0]                   floor_sum    [LANES],
    input  logic [COUNT_W-1:0]                   floor_count,
    output logic                                 levels_done,
    output logic [  LANES-1:0][LANE_SHIFT_W-1:0] lane_shift,

    // Bins of the second pass
    input  logic               enable,
    input  logic [POWER_W-1:0] lane_power    [LANES],
    output logic [POWER_W-1:0] weighted_power
);

  localparam int unsigned DIVISOR_W = 32;
  localparam int unsigned NUMERATOR_W = COUNT_W + 56;
  localparam int unsigned QUOTIENT_W = 37;
  localparam int unsigned SUM_LEAD_W = $clog2(SUM_W);
  localparam int unsigned QUOTIENT_LEAD_W = $clog2(QUOTIENT_W);
  localparam int unsigned PRODUCT_W = POWER_W + WEIGHT_W;
  localparam logic [LANE_SHIFT_W-1:0] SHIFT_LIMIT = '1;

  typedef enum logic [2:0] {
    WS_IDLE,
    WS_PREPARE,
    WS_START,
    WS_DIVIDE,
    WS_WEIGHED,
    WS_LEVEL_PREPARE,
    WS_LEVEL,
    WS_LEVELED
  } weight_state_e;

  function automatic logic [SUM_LEAD_W-1:0] sum_lead(input logic [SUM_W-1:0] value);
    sum_lead = '0;
    for (int position = 0; position < SUM_W; position++) begin
      if (value[position]) sum_lead = SUM_LEAD_W'(position);
    end
  endfunction

  function automatic logic [QUOTIENT_LEAD_W-1:0] quotient_lead(input logic [QUOTIENT_W-1:0] value);
    quotient_lead = '0;
    for (int position = 0; position < QUOTIENT_W; position++) begin
      if (value[position]) quotient_lead = QUOTIENT_LEAD_W'(position);
    end
  endfunction

  function automatic logic [DIVISOR_W-1:0] count_aligned(input logic [COUNT_W-1:0] count);
    count_aligned = '0;
    for (int position = 0; position < COUNT_W; position++) begin
      if (count[position]) count_aligned = DIVISOR_W'(count) << (DIVISOR_W - 1 - position);
    end
  endfunction

  weight_state_e                       state;
  logic                                lane;
  logic          [        COUNT_W-1:0] count;
  logic          [      DIVISOR_W-1:0] count_top;
  logic          [      DIVISOR_W-1:0] divisor;
  logic          [     SUM_LEAD_W-1:0] lead;
  logic          [          LANES-1:0] weighted;
  logic          [   LEVEL_LOG2_W-1:0] level_log2    [LANES];
  logic          [       WEIGHT_W-1:0] gain          [LANES];
  logic          [ WEIGHT_SHIFT_W-1:0] gain_shift    [LANES];
  logic          [   LEVEL_LOG2_W-1:0] lowest_level;
  logic                                divide_start;
  logic                                divide_done;
  // The quotient C x 2^56 / D lies in [2^24, 2^36] because C is 1 to 2,048 and D has its top
  // bit set, so its upper bits stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [    NUMERATOR_W-1:0] quotient;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [     QUOTIENT_W-1:0] mantissa;
  logic          [QUOTIENT_LEAD_W-1:0] mantissa_lead;
  logic          [          SUM_W-1:0] level_sum;

  // A floor of 0 without the peak counts as 1
  assign level_sum     = (floor_sum[lane] == '0) ? SUM_W'(1) : floor_sum[lane];

  assign mantissa      = quotient[QUOTIENT_W-1:0];
  assign mantissa_lead = quotient_lead(mantissa);
  assign divide_start  = (state == WS_START) && weighted[lane];

  wr_fft_divider #(
      .NUMERATOR_W  (NUMERATOR_W),
      .DENOMINATOR_W(DIVISOR_W)
  ) u_reciprocal (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (divide_start),
      .numerator  ({count, 56'd0}),
      .denominator(divisor),
      .done       (divide_done),
      .quotient   (quotient)
  );

  // Shift of each weighted lane's floor over the lower one
  always_comb begin
    if (weighted == 2'b11) begin
      lowest_level = (level_log2[0] < level_log2[1]) ? level_log2[0] : level_log2[1];
    end else begin
      lowest_level = weighted[1] ? level_log2[1] : level_log2[0];
    end
  end

  function automatic logic [LANE_SHIFT_W-1:0] limited(input logic [LEVEL_LOG2_W-1:0] value);
    limited = (value > LEVEL_LOG2_W'(SHIFT_LIMIT)) ? SHIFT_LIMIT : LANE_SHIFT_W'(value);
  endfunction

  // Reciprocal of each lane's floor, one lane after the other
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= WS_IDLE;
      lane          <= 1'b0;
      count         <= '0;
      count_top     <= '0;
      divisor       <= '0;
      lead          <= '0;
      weighted      <= '0;
      done          <= 1'b0;
      lane_weighted <= '0;
      levels_done   <= 1'b0;
      lane_shift    <= '0;
      for (int index = 0; index < LANES; index++) begin
        level_log2[index] <= '0;
        gain[index]       <= '0;
        gain_shift[index] <= '0;
      end
    end else begin
      done        <= 1'b0;
      levels_done <= 1'b0;
      case (state)
        WS_IDLE: begin
          if (start) begin
            state <= WS_PREPARE;
            lane  <= 1'b0;
            count <= range_count;
          end else if (levels_start) begin
            state <= WS_LEVEL_PREPARE;
            lane  <= 1'b0;
          end
        end

        // Align the sum's leading one to bit 31 of the divisor
        WS_PREPARE: begin
          state          <= WS_START;
          lead           <= sum_lead(lane_sum[lane]);
          divisor        <= DIVISOR_W'({lane_sum[lane], 31'd0} >> sum_lead(lane_sum[lane]));
          weighted[lane] <= lane_active[lane] && (lane_sum[lane] != '0);
        end

        WS_START: begin
          if (weighted[lane]) begin
            state <= WS_DIVIDE;
          end else begin
            gain[lane]       <= '0;
            gain_shift[lane] <= '0;
            state            <= lane ? WS_WEIGHED : WS_PREPARE;
            lane             <= 1'b1;
          end
        end

        // Keep 24 bits of the quotient and fold the rest into the shift
        WS_DIVIDE: begin
          if (divide_done) begin
            gain[lane] <= WEIGHT_W'(mantissa >> (mantissa_lead - QUOTIENT_LEAD_W'(23)));
            gain_shift[lane] <= WEIGHT_SHIFT_W'(lead) + WEIGHT_SHIFT_W'(36) -
                                WEIGHT_SHIFT_W'(mantissa_lead);
            state <= lane ? WS_WEIGHED : WS_PREPARE;
            lane <= 1'b1;
          end
        end

        WS_WEIGHED: begin
          state         <= WS_IDLE;
          done          <= 1'b1;
          lane_weighted <= weighted;
        end

        // Align the floor without the peak bins, and its count, for the lane's level
        WS_LEVEL_PREPARE: begin
          state     <= WS_LEVEL;
          lead      <= sum_lead(level_sum);
          divisor   <= DIVISOR_W'({level_sum, 31'd0} >> sum_lead(level_sum));
          count_top <= count_aligned(floor_count);
        end

        // Level is 2e + floor(log2 S') + 1, less one where the mantissa of S' is below C''s
        WS_LEVEL: begin
          level_log2[lane] <= LEVEL_LOG2_W'({lane_exponent[lane], 1'b0}) + LEVEL_LOG2_W'(lead) +
                              LEVEL_LOG2_W'(1) - LEVEL_LOG2_W'(divisor < count_top);
          state <= lane ? WS_LEVELED : WS_LEVEL_PREPARE;
          lane <= 1'b1;
        end

        WS_LEVELED: begin
          state       <= WS_IDLE;
          levels_done <= 1'b1;
          for (int index = 0; index < LANES; index++) begin
            lane_shift[index] <= weighted[index] ? limited(level_log2[index] - lowest_level) : '0;
          end
        end

        default: state <= WS_IDLE;
      endcase
    end
  end

  // Weighted power: each lane's |X|^2 x 4,096 C / S, saturated, then their sum
  logic [PRODUCT_W-1:0] product  [LANES] [2];
  logic [PRODUCT_W-1:0] shifted  [LANES];
  logic [  POWER_W-1:0] term     [LANES];
  logic [    POWER_W:0] term_sum;

  always_comb begin
    for (int index = 0; index < LANES; index++) begin
      shifted[index] = product[index][1] >> gain_shift[index];
    end
    term_sum = (POWER_W + 1)'(term[0]) + (POWER_W + 1)'(term[1]);
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int index = 0; index < LANES; index++) begin
        product[index][0] <= PRODUCT_W'(lane_power[index]) * PRODUCT_W'(gain[index]);
        product[index][1] <= product[index][0];
        term[index] <= (shifted[index][PRODUCT_W-1:POWER_W] != '0) ? '1 :
                       shifted[index][POWER_W-1:0];
      end
      weighted_power <= term_sum[POWER_W] ? '1 : term_sum[POWER_W-1:0];
    end
  end

endmodule

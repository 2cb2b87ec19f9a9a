// Tracker Es/N0 moments

module wr_trk_moments
  import wr_pkg::*;
  import wr_trk_pkg::*;
(
    input  logic                  clk,
    input  logic                  symbol_end,
    input  logic                  s9_negative,
    input  logic                  decision_valid,
    input  logic                  decision,
    input  logic     [NORM_W-1:0] abs_norm_i,
    input  moments_t              s9_moments,
    output moments_t              s11_moments_next
);

  // Transition loss constants
  localparam logic signed [LOSS_W-1:0] START_LOSS = LOSS_W'(LOSS_START);
  localparam logic signed [RESIDUAL_W-1:0] STEP_HALF = RESIDUAL_W'(1 << (LOSS_STEP_SHIFT - 1));
  localparam logic signed [RESIDUAL_W-1:0] MEAN_VALUE = RESIDUAL_W'(1 << NORM_BITS);
  localparam logic signed [RESIDUAL_W-1:0] MAX_LOSS = RESIDUAL_W'((1 << (LOSS_W - 1)) - 1);
  localparam logic signed [RESIDUAL_W-1:0] MIN_LOSS = -RESIDUAL_W'(1 << (LOSS_W - 1));

  // Moment steps, as wide as the second moment's
  localparam int unsigned MOMENT_STEP_W = M2_W + 10;

  // Stage 9 moment step
  logic           [            MU_W-1:0] s9_mu_next;
  logic           [  MOMENT_COUNT_W-1:0] s9_count_next;
  logic           [                 3:0] s9_moment_shift;
  logic           [                 1:0] s9_moment_fraction;
  logic                                  s9_trail;
  logic           [  MOMENT_VALUE_W-1:0] s9_moment_value;
  moment_action_e                        s9_moment_action;
  logic           [            MU_W-1:0] mu_value;
  logic signed    [   MOMENT_STEP_W-1:0] mu_difference;
  logic           [            MU_W-1:0] mu_step;

  // Stage 9 transition losses
  logic                                  s9_loss_restart;
  logic                                  s9_learning;
  logic signed    [          LOSS_W-1:0] s9_lead_loss;
  logic signed    [          LOSS_W-1:0] s9_trail_loss;
  logic signed    [          NORM_W+3:0] held_value;
  logic signed    [          NORM_W+3:0] lead_value;
  logic signed    [          NORM_W+3:0] trail_value;
  logic signed    [          NORM_W+3:0] value_sum;
  logic signed    [      RESIDUAL_W-1:0] held_wide;
  logic signed    [      RESIDUAL_W-1:0] residual;
  logic signed    [      RESIDUAL_W-1:0] residual_sum;
  logic signed    [      RESIDUAL_W-1:0] lead_step;
  logic signed    [      RESIDUAL_W-1:0] trail_step;
  logic signed    [      RESIDUAL_W-1:0] lead_sum;
  logic signed    [      RESIDUAL_W-1:0] trail_sum;
  logic signed    [          LOSS_W-1:0] lead_next;
  logic signed    [          LOSS_W-1:0] trail_next;

  // Stages 10 and 11: second moment
  moments_t                              s10_moments;
  logic           [                 3:0] s10_moment_shift;
  logic           [                 1:0] s10_moment_fraction;
  moment_action_e                        s10_moment_action;
  moments_t                              s11_moments;
  logic           [                 3:0] s11_moment_shift;
  logic           [                 1:0] s11_moment_fraction;
  moment_action_e                        s11_moment_action;
  logic signed    [2*MOMENT_VALUE_W+1:0] re_square;
  logic           [            M2_W+8:0] re_square_scaled;
  logic signed    [   MOMENT_STEP_W-1:0] m2_difference;
  logic           [            M2_W-1:0] m2_step;

  // Weigh a difference by 2^-shift times 1, 3/4, 5/8 or 9/16, each term rounded on its own
  function automatic logic signed [MOMENT_STEP_W-1:0] weighted_step(
      input logic signed [MOMENT_STEP_W-1:0] difference, input logic [3:0] shift,
      input logic [1:0] fraction);
    logic        [              4:0] first_shift;
    logic        [              4:0] second_shift;
    logic signed [MOMENT_STEP_W-1:0] first_half;
    logic signed [MOMENT_STEP_W-1:0] second_half;
    logic signed [MOMENT_STEP_W-1:0] first_term;
    logic signed [MOMENT_STEP_W-1:0] second_term;
    case (fraction)
      2'd0, 2'd1: first_shift = {1'b0, shift};
      default:    first_shift = {1'b0, shift} + 5'd1;
    endcase
    case (fraction)
      2'd1:    second_shift = {1'b0, shift} + 5'd2;
      2'd2:    second_shift = {1'b0, shift} + 5'd3;
      default: second_shift = {1'b0, shift} + 5'd4;
    endcase
    first_half  = MOMENT_STEP_W'(1) <<< (first_shift - 5'd1);
    second_half = MOMENT_STEP_W'(1) <<< (second_shift - 5'd1);
    first_term  = (difference + first_half) >>> first_shift;
    second_term = (difference + second_half) >>> second_shift;
    case (fraction)
      2'd0:    return first_term;
      2'd1:    return first_term - second_term;
      default: return first_term + second_term;
    endcase
  endfunction

  // Restart the losses as the moments start, and learn them only while the moments run
  assign s9_loss_restart = !s9_moments.valid &&
      (s9_moments.count >= MOMENT_COUNT_W'(MOMENT_HOLDOFF));
  assign s9_learning = symbol_end && (s9_moments.valid || s9_loss_restart);
  assign s9_lead_loss = s9_loss_restart ? START_LOSS : s9_moments.lead_loss;
  assign s9_trail_loss = s9_loss_restart ? START_LOSS : s9_moments.trail_loss;

  // Weigh the previous symbol, now that the transitions on both sides of it are known
  assign s9_trail = decision_valid && (s9_negative != decision);
  assign held_value = {3'b000, s9_moments.held_abs, 1'b0};
  assign lead_value = (NORM_W + 4)'(s9_lead_loss >>> LOSS_VALUE_SHIFT);
  assign trail_value = (NORM_W + 4)'(s9_trail_loss >>> LOSS_VALUE_SHIFT);
  assign value_sum = held_value + (s9_moments.held_lead ? lead_value : '0) +
      (s9_trail ? trail_value : '0);
  assign s9_moment_value = (value_sum < 0) ? '0 : MOMENT_VALUE_W'(value_sum);

  // Fit each side's loss to the symbol by a step of 2^-6, the sides centred on one half
  assign held_wide = {{(RESIDUAL_W - NORM_W) {1'b0}}, s9_moments.held_abs};
  assign residual = (held_wide - MEAN_VALUE) <<< RESIDUAL_FRACTION;
  assign residual_sum = residual +
      (s9_moments.held_lead ? RESIDUAL_W'(s9_lead_loss) : -RESIDUAL_W'(s9_lead_loss)) +
      (s9_trail ? RESIDUAL_W'(s9_trail_loss) : -RESIDUAL_W'(s9_trail_loss));
  assign lead_step = ((s9_moments.held_lead ? -residual_sum : residual_sum) + STEP_HALF) >>>
      LOSS_STEP_SHIFT;
  assign trail_step = ((s9_trail ? -residual_sum : residual_sum) + STEP_HALF) >>> LOSS_STEP_SHIFT;
  assign lead_sum = RESIDUAL_W'(s9_lead_loss) + lead_step;
  assign trail_sum = RESIDUAL_W'(s9_trail_loss) + trail_step;

  // Saturate the losses
  always_comb begin
    if (lead_sum > MAX_LOSS) begin
      lead_next = LOSS_W'(MAX_LOSS);
    end else if (lead_sum < MIN_LOSS) begin
      lead_next = LOSS_W'(MIN_LOSS);
    end else begin
      lead_next = LOSS_W'(lead_sum);
    end
    if (trail_sum > MAX_LOSS) begin
      trail_next = LOSS_W'(MAX_LOSS);
    end else if (trail_sum < MIN_LOSS) begin
      trail_next = LOSS_W'(MIN_LOSS);
    end else begin
      trail_next = LOSS_W'(trail_sum);
    end
  end

  // Weigh a symbol's moments by about 1 / (count + 1), and by no less than 1/1,024
  always_comb begin
    logic [MOMENT_COUNT_W:0] count_plus;
    count_plus = {1'b0, s9_moments.count} + 1'b1;
    s9_moment_shift = '0;
    for (int bit_index = 1; bit_index <= MOMENT_SHIFT_MAX; bit_index++) begin
      if (count_plus[bit_index]) begin
        s9_moment_shift = 4'(bit_index);
      end
    end
    s9_moment_fraction = 2'({count_plus, 2'b00} >> s9_moment_shift);
  end

  assign mu_value = MU_W'(s9_moment_value) << (MU_FRACTION - 1);
  assign mu_difference = MOMENT_STEP_W'(mu_value) - MOMENT_STEP_W'(s9_moments.mu);
  assign mu_step = MU_W'(weighted_step(mu_difference, s9_moment_shift, s9_moment_fraction));

  // Start the moments once the amplitude average has settled, then average with rounding
  always_comb begin
    s9_mu_next       = s9_moments.mu;
    s9_count_next    = s9_moments.count;
    s9_moment_action = MOMENT_NONE;

    if (symbol_end) begin
      if (s9_moments.valid) begin
        s9_moment_action = MOMENT_UPDATE;
        s9_mu_next = s9_moments.mu + mu_step;
        s9_count_next = (s9_moments.count == '1) ? s9_moments.count : s9_moments.count + 1'b1;
      end else if (s9_moments.count < MOMENT_COUNT_W'(MOMENT_HOLDOFF)) begin
        s9_moment_action = MOMENT_HOLD;
        s9_count_next    = s9_moments.count + 1'b1;
      end else begin
        s9_moment_action = MOMENT_START;
        s9_mu_next       = MU_W'(s9_moment_value) << (MU_FRACTION - 1);
        s9_count_next    = MOMENT_COUNT_W'(1);
      end
    end
  end

  // Stages 10 and 11: carry the first moment and the step
  always_ff @(posedge clk) begin
    s10_moments       <= s9_moments;
    s10_moments.mu    <= s9_mu_next;
    s10_moments.count <= s9_count_next;
    if (s9_learning) begin
      s10_moments.lead_loss  <= lead_next;
      s10_moments.trail_loss <= trail_next;
    end
    if (symbol_end) begin
      s10_moments.held_abs  <= abs_norm_i;
      s10_moments.held_lead <= s9_trail;
    end
    s10_moment_shift    <= s9_moment_shift;
    s10_moment_fraction <= s9_moment_fraction;
    s10_moment_action   <= s9_moment_action;
    s11_moments         <= s10_moments;
    s11_moment_shift    <= s10_moment_shift;
    s11_moment_fraction <= s10_moment_fraction;
    s11_moment_action   <= s10_moment_action;
  end

  // Stage 11: square the moment value and write the second moment
  wr_mult #(
      .A_W(MOMENT_VALUE_W + 1),
      .B_W(MOMENT_VALUE_W + 1)
  ) u_re_square (
      .clk    (clk),
      .a      ($signed({1'b0, s9_moment_value})),
      .b      ($signed({1'b0, s9_moment_value})),
      .product(re_square)
  );

  assign re_square_scaled = (M2_W + 9)'($unsigned(re_square)) << (M2_FRACTION - 2);
  assign m2_difference = $signed({1'b0, re_square_scaled}) - $signed({10'b0, s11_moments.m2});
  assign m2_step = M2_W'(weighted_step(m2_difference, s11_moment_shift, s11_moment_fraction));

  always_comb begin
    s11_moments_next = s11_moments;
    case (s11_moment_action)
      MOMENT_UPDATE: begin
        s11_moments_next.m2 = s11_moments.m2 + m2_step;
      end
      MOMENT_START: begin
        s11_moments_next.valid = 1'b1;
        s11_moments_next.m2    = M2_W'(re_square_scaled);
      end
      default: ;
    endcase
  end

endmodule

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

  // Stage 9 moment step
  logic           [            MU_W-1:0] s9_mu_next;
  logic           [  MOMENT_COUNT_W-1:0] s9_count_next;
  logic           [                 3:0] s9_moment_shift;
  logic                                  s9_trail;
  logic           [  MOMENT_VALUE_W-1:0] s9_moment_value;
  moment_action_e                        s9_moment_action;
  logic signed    [            MU_W+1:0] moment_half;

  // Stages 10 and 11: second moment
  moments_t                              s10_moments;
  logic           [                 3:0] s10_moment_shift;
  moment_action_e                        s10_moment_action;
  moments_t                              s11_moments;
  logic           [                 3:0] s11_moment_shift;
  moment_action_e                        s11_moment_action;
  logic signed    [2*MOMENT_VALUE_W+1:0] re_square;
  logic           [            M2_W+8:0] re_square_scaled;
  logic signed    [            M2_W+9:0] moment_half_late;

  assign moment_half = (MU_W + 2)'(1) << (s9_moment_shift - 1'b1);

  // Weigh the previous symbol, now that the transitions on both sides of it are known
  assign s9_trail = decision_valid && (s9_negative != decision);
  assign s9_moment_value = {1'b0, s9_moments.held_abs, 1'b0} +
      MOMENT_VALUE_W'(EDGE_LOSS * (32'(s9_moments.held_lead) + 32'(s9_trail)));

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
  end

  // Start the moments once the amplitude average has settled, then average with rounding
  always_comb begin
    s9_mu_next       = s9_moments.mu;
    s9_count_next    = s9_moments.count;
    s9_moment_action = MOMENT_NONE;

    if (symbol_end) begin
      if (s9_moments.valid) begin
        s9_moment_action = MOMENT_UPDATE;
        s9_mu_next = s9_moments.mu +
            MU_W'(($signed({1'b0, MU_W'(s9_moment_value) << (MU_FRACTION - 1)}) -
                   $signed({1'b0, s9_moments.mu}) + moment_half) >>> s9_moment_shift);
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
    if (symbol_end) begin
      s10_moments.held_abs  <= abs_norm_i;
      s10_moments.held_lead <= s9_trail;
    end
    s10_moment_shift  <= s9_moment_shift;
    s10_moment_action <= s9_moment_action;
    s11_moments       <= s10_moments;
    s11_moment_shift  <= s10_moment_shift;
    s11_moment_action <= s10_moment_action;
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
  assign moment_half_late = (M2_W + 10)'(1) << (s11_moment_shift - 1'b1);

  always_comb begin
    s11_moments_next = s11_moments;
    case (s11_moment_action)
      MOMENT_UPDATE: begin
        s11_moments_next.m2 = s11_moments.m2 +
            M2_W'(($signed({1'b0, re_square_scaled}) - $signed({10'b0, s11_moments.m2}) +
                   $signed(moment_half_late)) >>> s11_moment_shift);
      end
      MOMENT_START: begin
        s11_moments_next.valid = 1'b1;
        s11_moments_next.m2    = M2_W'(re_square_scaled);
      end
      default: ;
    endcase
  end

endmodule

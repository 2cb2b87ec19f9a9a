// Tracker Es/N0 moments

module wr_trk_moments
  import wr_pkg::*;
  import wr_trk_pkg::*;
(
    input  logic                  clk,
    input  logic                  symbol_end,
    input  logic                  s11_negative,
    input  logic                  decision_valid,
    input  logic                  decision,
    input  logic     [NORM_W-1:0] abs_norm_i,
    input  moments_t              s11_moments,
    output moments_t              s13_moments_next
);

  // Stage 11 moment step
  logic           [            MU_W-1:0] s11_mu_next;
  logic           [  MOMENT_COUNT_W-1:0] s11_count_next;
  logic           [                 3:0] s11_moment_shift;
  logic                                  s11_trail;
  logic           [  MOMENT_VALUE_W-1:0] s11_moment_value;
  moment_action_e                        s11_moment_action;
  logic signed    [            MU_W+1:0] moment_half;

  // Stages 12 and 13: second moment
  moments_t                              s12_moments;
  logic           [                 3:0] s12_moment_shift;
  moment_action_e                        s12_moment_action;
  moments_t                              s13_moments;
  logic           [                 3:0] s13_moment_shift;
  moment_action_e                        s13_moment_action;
  logic signed    [2*MOMENT_VALUE_W+1:0] re_square;
  logic           [            M2_W+8:0] re_square_scaled;
  logic signed    [            M2_W+9:0] moment_half_late;

  assign moment_half = (MU_W + 2)'(1) << (s11_moment_shift - 1'b1);

  // Weigh the previous symbol, now that the transitions on both sides of it are known
  assign s11_trail = decision_valid && (s11_negative != decision);
  assign s11_moment_value = {1'b0, s11_moments.held_abs, 1'b0} +
      MOMENT_VALUE_W'(EDGE_LOSS * (32'(s11_moments.held_lead) + 32'(s11_trail)));

  // Weigh a symbol's moments by about 1 / (count + 1), and by no less than 1/1,024
  always_comb begin
    logic [MOMENT_COUNT_W:0] count_plus;
    count_plus = {1'b0, s11_moments.count} + 1'b1;
    s11_moment_shift = '0;
    for (int bit_index = 1; bit_index <= MOMENT_SHIFT_MAX; bit_index++) begin
      if (count_plus[bit_index]) begin
        s11_moment_shift = 4'(bit_index);
      end
    end
  end

  // Start the moments once the amplitude average has settled, then average with rounding
  always_comb begin
    s11_mu_next       = s11_moments.mu;
    s11_count_next    = s11_moments.count;
    s11_moment_action = MOMENT_NONE;

    if (symbol_end) begin
      if (s11_moments.valid) begin
        s11_moment_action = MOMENT_UPDATE;
        s11_mu_next = s11_moments.mu +
            MU_W'(($signed({1'b0, MU_W'(s11_moment_value) << (MU_FRACTION - 1)}) -
                   $signed({1'b0, s11_moments.mu}) + moment_half) >>> s11_moment_shift);
        s11_count_next = (s11_moments.count == '1) ? s11_moments.count : s11_moments.count + 1'b1;
      end else if (s11_moments.count < MOMENT_COUNT_W'(MOMENT_HOLDOFF)) begin
        s11_moment_action = MOMENT_HOLD;
        s11_count_next    = s11_moments.count + 1'b1;
      end else begin
        s11_moment_action = MOMENT_START;
        s11_mu_next       = MU_W'(s11_moment_value) << (MU_FRACTION - 1);
        s11_count_next    = MOMENT_COUNT_W'(1);
      end
    end
  end

  // Stages 12 and 13: carry the first moment and the step
  always_ff @(posedge clk) begin
    s12_moments       <= s11_moments;
    s12_moments.mu    <= s11_mu_next;
    s12_moments.count <= s11_count_next;
    if (symbol_end) begin
      s12_moments.held_abs  <= abs_norm_i;
      s12_moments.held_lead <= s11_trail;
    end
    s12_moment_shift  <= s11_moment_shift;
    s12_moment_action <= s11_moment_action;
    s13_moments       <= s12_moments;
    s13_moment_shift  <= s12_moment_shift;
    s13_moment_action <= s12_moment_action;
  end

  // Stage 13: square the moment value and write the second moment
  wr_mult #(
      .A_W(MOMENT_VALUE_W + 1),
      .B_W(MOMENT_VALUE_W + 1)
  ) u_re_square (
      .clk    (clk),
      .a      ($signed({1'b0, s11_moment_value})),
      .b      ($signed({1'b0, s11_moment_value})),
      .product(re_square)
  );

  assign re_square_scaled = (M2_W + 9)'($unsigned(re_square)) << (M2_FRACTION - 2);
  assign moment_half_late = (M2_W + 10)'(1) << (s13_moment_shift - 1'b1);

  always_comb begin
    s13_moments_next = s13_moments;
    case (s13_moment_action)
      MOMENT_UPDATE: begin
        s13_moments_next.m2 = s13_moments.m2 +
            M2_W'(($signed({1'b0, re_square_scaled}) - $signed({10'b0, s13_moments.m2}) +
                   $signed(moment_half_late)) >>> s13_moment_shift);
      end
      MOMENT_START: begin
        s13_moments_next.valid = 1'b1;
        s13_moments_next.m2    = M2_W'(re_square_scaled);
      end
      default: ;
    endcase
  end

endmodule

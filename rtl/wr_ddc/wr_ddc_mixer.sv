// Complex mixer

module wr_ddc_mixer
  import wr_pkg::CHAN_SAMPLE_W;
  import wr_ddc_pkg::*;
(
    input  logic                            clk,
    input  logic                            enable,
    input  logic signed [CHAN_SAMPLE_W-1:0] in_i,
    input  logic signed [CHAN_SAMPLE_W-1:0] in_q,
    input  logic signed [       SINE_W-1:0] nco_sine,
    input  logic signed [       SINE_W-1:0] nco_cosine,
    output sample_t                         mixed
);

  localparam int unsigned PRODUCT_W = CHAN_SAMPLE_W + SINE_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned OUT_SHIFT = CHAN_SAMPLE_W - 1;

  logic signed [       SINE_W-1:0] sine;
  logic signed [       SINE_W-1:0] cosine;
  logic signed [CHAN_SAMPLE_W-1:0] held_i;
  logic signed [CHAN_SAMPLE_W-1:0] held_q;
  logic signed [    PRODUCT_W-1:0] i_cos;
  logic signed [    PRODUCT_W-1:0] q_sin;
  logic signed [    PRODUCT_W-1:0] q_cos;
  logic signed [    PRODUCT_W-1:0] i_sin;
  logic signed [        SUM_W-1:0] sum_i;
  logic signed [        SUM_W-1:0] sum_q;

  // Register sine and cosine beside the sample
  always_ff @(posedge clk) begin
    if (enable) begin
      held_i <= in_i;
      held_q <= in_q;
      sine   <= nco_sine;
      cosine <= nco_cosine;
    end
  end

  // Multiply by exp(-j phase)
  wr_mult #(
      .A_W(CHAN_SAMPLE_W),
      .B_W(SINE_W)
  ) u_i_cos (
      .clk    (clk),
      .a      (held_i),
      .b      (cosine),
      .product(i_cos)
  );

  wr_mult #(
      .A_W(CHAN_SAMPLE_W),
      .B_W(SINE_W)
  ) u_q_sin (
      .clk    (clk),
      .a      (held_q),
      .b      (sine),
      .product(q_sin)
  );

  wr_mult #(
      .A_W(CHAN_SAMPLE_W),
      .B_W(SINE_W)
  ) u_q_cos (
      .clk    (clk),
      .a      (held_q),
      .b      (cosine),
      .product(q_cos)
  );

  wr_mult #(
      .A_W(CHAN_SAMPLE_W),
      .B_W(SINE_W)
  ) u_i_sin (
      .clk    (clk),
      .a      (held_i),
      .b      (sine),
      .product(i_sin)
  );

  // Round to the stage width
  assign sum_i   = SUM_W'(i_cos) + SUM_W'(q_sin) + SUM_W'(2 ** (OUT_SHIFT - 1));
  assign sum_q   = SUM_W'(q_cos) - SUM_W'(i_sin) + SUM_W'(2 ** (OUT_SHIFT - 1));
  assign mixed.i = clamp_sample(ACC_W'(sum_i >>> OUT_SHIFT));
  assign mixed.q = clamp_sample(ACC_W'(sum_q >>> OUT_SHIFT));

endmodule

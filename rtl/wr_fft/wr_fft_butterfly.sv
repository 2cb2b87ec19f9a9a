// Radix-2 decimation-in-frequency butterfly

module wr_fft_butterfly
  import wr_fft_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               enable,
    input logic [SHIFT_W-1:0] shift,

    // Operands, twiddle one cycle later
    input logic                        in_valid,
    input complex_t                    in_a,
    input complex_t                    in_b,
    input logic signed [TWIDDLE_W-1:0] w_re,
    input logic signed [TWIDDLE_W-1:0] w_im,

    // Results four cycles after the operands
    output logic                out_valid,
    output complex_t            out_a,
    output complex_t            out_b,
    output logic     [DATA_W:0] out_level
);

  localparam int unsigned WIDE_W = DATA_W + 1;
  localparam int unsigned PRODUCT_W = WIDE_W + TWIDDLE_W;
  localparam int unsigned PRODUCT_SUM_W = PRODUCT_W + 1;

  // Sum and difference
  logic                     sum_valid;
  logic signed [WIDE_W-1:0] sum_re;
  logic signed [WIDE_W-1:0] sum_im;
  logic signed [WIDE_W-1:0] difference_re;
  logic signed [WIDE_W-1:0] difference_im;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      sum_re        <= WIDE_W'(in_a.re) + WIDE_W'(in_b.re);
      sum_im        <= WIDE_W'(in_a.im) + WIDE_W'(in_b.im);
      difference_re <= WIDE_W'(in_a.re) - WIDE_W'(in_b.re);
      difference_im <= WIDE_W'(in_a.im) - WIDE_W'(in_b.im);
    end
  end

  // Twiddle multiply over two register stages
  logic                        product_valid[2];
  logic signed [PRODUCT_W-1:0] product_rr   [2];
  logic signed [PRODUCT_W-1:0] product_ii   [2];
  logic signed [PRODUCT_W-1:0] product_ri   [2];
  logic signed [PRODUCT_W-1:0] product_ir   [2];
  logic signed [   WIDE_W-1:0] delayed_re   [2];
  logic signed [   WIDE_W-1:0] delayed_im   [2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid[0] <= 1'b0;
      product_valid[1] <= 1'b0;
    end else begin
      product_valid[0] <= sum_valid;
      product_valid[1] <= product_valid[0];
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      product_rr[0] <= difference_re * w_re;
      product_ii[0] <= difference_im * w_im;
      product_ri[0] <= difference_re * w_im;
      product_ir[0] <= difference_im * w_re;
      delayed_re[0] <= sum_re;
      delayed_im[0] <= sum_im;
      product_rr[1] <= product_rr[0];
      product_ii[1] <= product_ii[0];
      product_ri[1] <= product_ri[0];
      product_ir[1] <= product_ir[0];
      delayed_re[1] <= delayed_re[0];
      delayed_im[1] <= delayed_im[0];
    end
  end

  // Round and scale by the stage shift
  // Sums round half to even, because a half-up bias on every sum adds up coherently over a block.
  function automatic logic signed [DATA_W-1:0] scale_sum(input logic signed [WIDE_W-1:0] value,
                                                         input logic [SHIFT_W-1:0] amount);
    logic signed [WIDE_W-1:0] truncated;
    logic [SHIFT_W-1:0] dropped;
    logic [SHIFT_W-1:0] half;
    truncated = value >>> amount;
    dropped   = SHIFT_W'(value) & SHIFT_W'((2'd1 << amount) - 2'd1);
    half      = (amount == '0) ? '0 : SHIFT_W'(2'd1 << (amount - 1'b1));
    if (amount != '0 && (dropped > half || (dropped == half && truncated[0]))) begin
      truncated = truncated + 1'b1;
    end
    scale_sum = DATA_W'(truncated);
  endfunction

  function automatic logic signed [DATA_W-1:0] scale_product(
      input logic signed [PRODUCT_SUM_W-1:0] value, input logic [SHIFT_W-1:0] amount);
    logic signed [PRODUCT_SUM_W-1:0] rounded;
    logic [4:0] total;
    total = 5'(TWIDDLE_W - 1) + 5'(amount);
    rounded = value + (PRODUCT_SUM_W'(1) <<< (total - 1'b1));
    scale_product = DATA_W'(rounded >>> total);
  endfunction

  logic signed [PRODUCT_SUM_W-1:0] rotated_re;
  logic signed [PRODUCT_SUM_W-1:0] rotated_im;

  assign rotated_re = PRODUCT_SUM_W'(product_rr[1]) - PRODUCT_SUM_W'(product_ii[1]);
  assign rotated_im = PRODUCT_SUM_W'(product_ri[1]) + PRODUCT_SUM_W'(product_ir[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= product_valid[1];
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      out_a.re <= scale_sum(delayed_re[1], shift);
      out_a.im <= scale_sum(delayed_im[1], shift);
      out_b.re <= scale_product(rotated_re, shift);
      out_b.im <= scale_product(rotated_im, shift);
    end
  end

  // Bound on the larger result's magnitude, |re| + |im|, for the next stage's shift
  function automatic logic [DATA_W:0] level(input complex_t value);
    logic [DATA_W:0] magnitude_re;
    logic [DATA_W:0] magnitude_im;
    magnitude_re = value.re[DATA_W-1] ? -(DATA_W + 1)'(value.re) : (DATA_W + 1)'(value.re);
    magnitude_im = value.im[DATA_W-1] ? -(DATA_W + 1)'(value.im) : (DATA_W + 1)'(value.im);
    level = magnitude_re + magnitude_im;
  endfunction

  assign out_level = level(out_a) | level(out_b);

endmodule

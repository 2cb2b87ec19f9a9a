// Search FFT datapath lane

module wr_fft_lane
  import wr_pkg::*;
  import wr_fft_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Bank ports, shared by the lanes
    input logic                   a_en  [2],
    input logic                   a_we  [2],
    input logic [BANK_ADDR_W-1:0] a_addr[2],
    input logic                   b_en  [2],
    input logic                   b_we  [2],
    input logic [BANK_ADDR_W-1:0] b_addr[2],

    // Load
    input  logic            load_write,
    input  logic            load_bank,
    input  logic [     1:0] load_extra,
    input  logic [    31:0] rd_data,
    output logic [DATA_W:0] load_level,

    // Butterflies
    input  logic                        read_valid,
    input  logic                        read_a_bank,
    input  logic                        result_bank,
    input  logic        [  SHIFT_W-1:0] shift,
    input  logic signed [TWIDDLE_W-1:0] w_re,
    input  logic signed [TWIDDLE_W-1:0] w_im,
    output logic                        result_valid,
    output logic        [     DATA_W:0] result_level,

    // Post pass
    input  logic               post_bank,
    output logic [POWER_W-1:0] power
);

  // Banks
  complex_t a_wdata[2];
  complex_t a_rdata[2];
  complex_t b_wdata[2];

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    // Port B only writes
    /* verilator lint_off UNUSEDSIGNAL */
    complex_t unused_b_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    wr_ram_2p #(
        .WIDTH(2 * DATA_W),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .clk    (clk),
        .a_en   (a_en[bank] && enable),
        .a_we   (a_we[bank]),
        .a_addr (a_addr[bank]),
        .a_wdata(a_wdata[bank]),
        .a_wmask('1),
        .a_rdata(a_rdata[bank]),
        .b_en   (b_en[bank] && enable),
        .b_we   (b_we[bank]),
        .b_addr (b_addr[bank]),
        .b_wdata(b_wdata[bank]),
        .b_wmask('1),
        .b_rdata(unused_b_rdata)
    );
  end

  // Equalize the halves while loading
  function automatic complex_t load_sample(input logic [7:0] packed_sample,
                                           input logic [1:0] extra_shift);
    logic signed [DATA_W-1:0] value_i;
    logic signed [DATA_W-1:0] value_q;
    value_i = DATA_W'($signed(packed_sample[3:0]));
    value_q = DATA_W'($signed(packed_sample[7:4]));
    load_sample.re = value_i <<< (LOAD_SHIFT + 32'(extra_shift));
    load_sample.im = value_q <<< (LOAD_SHIFT + 32'(extra_shift));
  endfunction

  function automatic logic [DATA_W:0] level(input complex_t value);
    logic [DATA_W:0] magnitude_re;
    logic [DATA_W:0] magnitude_im;
    magnitude_re = value.re[DATA_W-1] ? -(DATA_W + 1)'(value.re) : (DATA_W + 1)'(value.re);
    magnitude_im = value.im[DATA_W-1] ? -(DATA_W + 1)'(value.im) : (DATA_W + 1)'(value.im);
    level = magnitude_re + magnitude_im;
  endfunction

  complex_t load_samples[4];

  always_comb begin
    for (int sample = 0; sample < 4; sample ++) begin
      load_samples[sample] = load_sample(rd_data[8*sample+:8], load_extra);
    end
    load_level = level(load_samples[0]) | level(load_samples[1]) | level(load_samples[2]) |
        level(load_samples[3]);
  end

  // Butterfly on the operands read last cycle
  complex_t operand_a;
  complex_t operand_b;
  complex_t result_a;
  complex_t result_b;

  assign operand_a = read_a_bank ? a_rdata[1] : a_rdata[0];
  assign operand_b = read_a_bank ? a_rdata[0] : a_rdata[1];

  wr_fft_butterfly u_butterfly (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .shift    (shift),
      .in_valid (read_valid),
      .in_a     (operand_a),
      .in_b     (operand_b),
      .w_re     (w_re),
      .w_im     (w_im),
      .out_valid(result_valid),
      .out_a    (result_a),
      .out_b    (result_b),
      .out_level(result_level)
  );

  // Write data: samples 0 and 3 of a word share a bank while loading, results go back by port B
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      a_wdata[bank] = '0;
      b_wdata[bank] = '0;
    end
    if (load_write) begin
      a_wdata[load_bank]  = load_samples[0];
      b_wdata[load_bank]  = load_samples[3];
      a_wdata[!load_bank] = load_samples[1];
      b_wdata[!load_bank] = load_samples[2];
    end
    if (result_valid) begin
      b_wdata[result_bank]  = result_a;
      b_wdata[!result_bank] = result_b;
    end
  end

  // Power of the bin read last cycle, over two multiplier stages
  complex_t                post_value;
  logic     [2*DATA_W-1:0] square_re  [2];
  logic     [2*DATA_W-1:0] square_im  [2];

  always_ff @(posedge clk) begin
    if (enable) begin
      post_value   <= post_bank ? a_rdata[1] : a_rdata[0];
      square_re[0] <= $unsigned((2 * DATA_W)'(post_value.re) * (2 * DATA_W)'(post_value.re));
      square_im[0] <= $unsigned((2 * DATA_W)'(post_value.im) * (2 * DATA_W)'(post_value.im));
      square_re[1] <= square_re[0];
      square_im[1] <= square_im[0];
      power        <= square_re[1] + square_im[1];
    end
  end

endmodule

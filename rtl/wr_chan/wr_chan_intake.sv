// Channelizer intake and input rotation

module wr_chan_intake
  import wr_pkg::*;
  import wr_chan_tables_pkg::*;
#(
    parameter int unsigned HISTORY_DEPTH = 384,
    parameter int unsigned HISTORY_ADDR_W = 9,
    parameter int unsigned BRANCH_W = 5,
    parameter int unsigned TAG_W = STAMP_W
) (
    input logic clk,
    input logic rst_n,

    // Samples from the ingress queue
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic signed [SAMPLE_W-1:0] in_i,
    input  logic signed [SAMPLE_W-1:0] in_q,
    input  logic                       in_frame_end,
    input  logic        [   TAG_W-1:0] in_tag,
    input  logic        [  GAIN_W-1:0] in_gain,
    input  logic                       end_allowed,

    // Progress of the filter pass
    input logic                      pass_start,
    input logic                      pass_reading,
    input logic [HISTORY_ADDR_W-1:0] pass_reads,

    // History write
    output logic                      write_enable,
    output logic [HISTORY_ADDR_W-1:0] write_addr,
    output logic [    2*SAMPLE_W-1:0] write_data,

    // Frame waiting for its pass
    output logic                      frame_pending,
    output logic [HISTORY_ADDR_W-1:0] frame_start_addr,
    output logic [      BRANCH_W-1:0] frame_branch,
    output logic [HISTORY_ADDR_W-1:0] frame_unwritten,
    output logic [         TAG_W-1:0] frame_tag,
    output logic [        GAIN_W-1:0] frame_gain
);

  localparam int unsigned PHASE_W = 6;
  localparam int unsigned COEFF_W = 16;
  localparam int unsigned PRODUCT_W = SAMPLE_W + COEFF_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned ROUNDED_W = SUM_W - (COEFF_W - 1);
  localparam int unsigned FILL_W = HISTORY_ADDR_W + 1;
  localparam logic [HISTORY_ADDR_W-1:0] LAST_ADDR = HISTORY_ADDR_W'(HISTORY_DEPTH - 1);
  localparam logic signed [ROUNDED_W-1:0] SAMPLE_MAX = ROUNDED_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] SAMPLE_MIN = -ROUNDED_W'(1 << (SAMPLE_W - 1));
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1 << (COEFF_W - 2));

  logic                             busy;
  logic        [               3:0] step;
  logic        [       PHASE_W-1:0] sample_index;
  logic signed [      SAMPLE_W-1:0] hold_i;
  logic signed [      SAMPLE_W-1:0] hold_q;
  logic                             hold_frame_end;
  logic        [         TAG_W-1:0] hold_tag;
  logic        [        GAIN_W-1:0] hold_gain;
  logic signed [       COEFF_W-1:0] cos_value;
  logic signed [       COEFF_W-1:0] sin_value;

  logic signed [      SAMPLE_W-1:0] mult_in;
  logic signed [     PRODUCT_W-1:0] product_cos;
  logic signed [     PRODUCT_W-1:0] product_sin;
  logic signed [     PRODUCT_W-1:0] i_cos;
  logic signed [     PRODUCT_W-1:0] i_sin;
  logic signed [         SUM_W-1:0] real_sum;
  logic signed [         SUM_W-1:0] imag_sum;
  logic signed [     ROUNDED_W-1:0] real_rounded;
  logic signed [     ROUNDED_W-1:0] imag_rounded;

  logic                             rotated_valid;
  logic signed [      SAMPLE_W-1:0] rotated_i;
  logic signed [      SAMPLE_W-1:0] rotated_q;
  logic                             rotated_frame_end;
  logic                             write_permitted;
  logic        [HISTORY_ADDR_W-1:0] writes_in_pass;
  logic        [HISTORY_ADDR_W-1:0] next_addr;
  logic        [        FILL_W-1:0] fill;
  logic        [        FILL_W-1:0] next_fill;

  // Take one sample at a time, and a frame's last sample only when allowed
  assign in_ready = rst_n && !busy && (end_allowed || !in_frame_end);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy         <= 1'b0;
      step         <= '0;
      sample_index <= '0;
    end else begin
      step <= {step[2:0], in_valid && in_ready};
      if (in_valid && in_ready) begin
        busy         <= 1'b1;
        sample_index <= sample_index + 1'b1;
      end else if (write_enable) begin
        busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      hold_i         <= in_i;
      hold_q         <= in_q;
      hold_frame_end <= in_frame_end;
      hold_tag       <= in_tag;
      hold_gain      <= in_gain;
      cos_value      <= rotation_cos(sample_index);
      sin_value      <= rotation_sin(sample_index);
    end
  end

  // Rotate by exp(-j pi n / 32), I through the multipliers first and Q next
  assign mult_in = step[1] ? hold_q : hold_i;

  wr_mult #(
      .A_W(SAMPLE_W),
      .B_W(COEFF_W)
  ) u_mult_cos (
      .clk    (clk),
      .a      (mult_in),
      .b      (cos_value),
      .product(product_cos)
  );

  wr_mult #(
      .A_W(SAMPLE_W),
      .B_W(COEFF_W)
  ) u_mult_sin (
      .clk    (clk),
      .a      (mult_in),
      .b      (sin_value),
      .product(product_sin)
  );

  always_ff @(posedge clk) begin
    if (step[2]) begin
      i_cos <= product_cos;
      i_sin <= product_sin;
    end
  end

  assign real_sum     = SUM_W'(i_cos) + SUM_W'(product_sin) + ROUND_HALF;
  assign imag_sum     = SUM_W'(product_cos) - SUM_W'(i_sin) + ROUND_HALF;
  assign real_rounded = ROUNDED_W'(real_sum >>> (COEFF_W - 1));
  assign imag_rounded = ROUNDED_W'(imag_sum >>> (COEFF_W - 1));

  // Saturate the rotated sample and hold it for the history
  always_ff @(posedge clk) begin
    if (step[3]) begin
      rotated_frame_end <= hold_frame_end;
      if (real_rounded > SAMPLE_MAX) begin
        rotated_i <= SAMPLE_W'(SAMPLE_MAX);
      end else if (real_rounded < SAMPLE_MIN) begin
        rotated_i <= SAMPLE_W'(SAMPLE_MIN);
      end else begin
        rotated_i <= SAMPLE_W'(real_rounded);
      end
      if (imag_rounded > SAMPLE_MAX) begin
        rotated_q <= SAMPLE_W'(SAMPLE_MAX);
      end else if (imag_rounded < SAMPLE_MIN) begin
        rotated_q <= SAMPLE_W'(SAMPLE_MIN);
      end else begin
        rotated_q <= SAMPLE_W'(imag_rounded);
      end
    end
  end

  // Write only over slots that the running pass has read
  assign write_permitted = !frame_pending && (!pass_reading || (writes_in_pass < pass_reads));
  assign write_enable = rotated_valid && write_permitted;
  assign write_data = {rotated_q, rotated_i};
  assign next_addr = (write_addr == LAST_ADDR) ? '0 : write_addr + 1'b1;
  assign next_fill = (fill == FILL_W'(HISTORY_DEPTH)) ? fill : fill + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotated_valid  <= 1'b0;
      write_addr     <= '0;
      writes_in_pass <= '0;
      fill           <= '0;
    end else begin
      if (step[3]) begin
        rotated_valid <= 1'b1;
      end else if (write_enable) begin
        rotated_valid <= 1'b0;
      end
      if (pass_start) begin
        writes_in_pass <= '0;
      end else if (write_enable) begin
        writes_in_pass <= writes_in_pass + 1'b1;
      end
      if (write_enable) begin
        write_addr <= next_addr;
        fill       <= next_fill;
      end
    end
  end

  // Hand the frame to the filter once its last sample is written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_pending <= 1'b0;
    end else if (write_enable && rotated_frame_end) begin
      frame_pending <= 1'b1;
    end else if (pass_start) begin
      frame_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_enable && rotated_frame_end) begin
      frame_start_addr <= next_addr;
      frame_branch     <= sample_index[BRANCH_W-1:0];
      frame_unwritten  <= HISTORY_ADDR_W'(FILL_W'(HISTORY_DEPTH) - next_fill);
      frame_tag        <= hold_tag;
      frame_gain       <= hold_gain;
    end
  end

endmodule

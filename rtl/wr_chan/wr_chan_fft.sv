// Channelizer branch sums and 32-point FFT

module wr_chan_fft
  import wr_pkg::*;
  import wr_chan_tables_pkg::*;
#(
    parameter int unsigned BRANCHES = 32,
    parameter int unsigned BRANCH_W = 5,
    parameter int unsigned MAC_W = 20,
    parameter int unsigned WORK_W = 22
) (
    input logic clk,
    input logic rst_n,

    // Products from the filter pass
    input logic                       mac_valid,
    input logic                       mac_first,
    input logic                       mac_last,
    input logic        [BRANCH_W-1:0] mac_branch,
    input logic signed [   MAC_W-1:0] mac_i,
    input logic signed [   MAC_W-1:0] mac_q,

    // Channel outputs
    output logic                            out_write,
    output logic                            out_last,
    output logic        [    CHANNEL_W-1:0] out_channel,
    output logic signed [CHAN_SAMPLE_W-1:0] out_i,
    output logic signed [CHAN_SAMPLE_W-1:0] out_q
);

  localparam int unsigned STAGES = BRANCH_W;
  localparam int unsigned STAGE_W = 3;
  localparam int unsigned BUTTERFLIES = BRANCHES / 2;
  localparam int unsigned BUTTERFLY_LATENCY = 5;
  localparam int unsigned STAGE_CYCLES = BUTTERFLIES + BUTTERFLY_LATENCY;
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned COEFF_W = 16;
  localparam int unsigned PRODUCT_W = WORK_W + COEFF_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned PHASE_W = 6;

  // Branch sums carry eight fraction bits, FFT words four
  localparam int unsigned LOAD_SHIFT = 4;
  localparam int unsigned OUT_SHIFT = 4;

  localparam logic signed [WORK_W-1:0] OUT_MAX = WORK_W'((1 << (CHAN_SAMPLE_W - 1)) - 1);
  localparam logic signed [WORK_W-1:0] OUT_MIN = -WORK_W'(1 << (CHAN_SAMPLE_W - 1));
  localparam logic signed [WORK_W-1:0] ROUND_HALF = WORK_W'(1 << (LOAD_SHIFT - 1));
  localparam logic signed [SUM_W-1:0] TWIDDLE_HALF = SUM_W'(1 << (COEFF_W - 2));

  typedef enum logic [1:0] {
    FFT_IDLE,
    FFT_BUTTERFLY,
    FFT_OUTPUT
  } fft_state_e;

  fft_state_e                  state;
  logic        [  STAGE_W-1:0] stage;
  logic        [   SLOT_W-1:0] slot;
  logic        [ BRANCH_W-1:0] out_index;

  logic signed [   WORK_W-1:0] branch_i      [BRANCHES];
  logic signed [   WORK_W-1:0] branch_q      [BRANCHES];
  logic signed [   WORK_W-1:0] accum_i;
  logic signed [   WORK_W-1:0] accum_q;
  logic signed [   WORK_W-1:0] work_i        [BRANCHES];
  logic signed [   WORK_W-1:0] work_q        [BRANCHES];

  logic                        issue;
  logic        [ BRANCH_W-1:0] upper_addr;
  logic        [ BRANCH_W-1:0] lower_addr;
  logic        [  PHASE_W-1:0] twiddle_index;

  logic        [          5:1] bf_valid;
  logic        [ BRANCH_W-1:0] bf_upper      [     5:1];
  logic        [ BRANCH_W-1:0] bf_lower      [     5:1];
  logic signed [   WORK_W-1:0] upper_i;
  logic signed [   WORK_W-1:0] upper_q;
  logic signed [   WORK_W-1:0] lower_i;
  logic signed [   WORK_W-1:0] lower_q;
  logic signed [  COEFF_W-1:0] twiddle_cos   [     2:1];
  logic signed [  COEFF_W-1:0] twiddle_sin   [     2:1];
  logic signed [   WORK_W-1:0] sum_i         [     5:2];
  logic signed [   WORK_W-1:0] sum_q         [     5:2];
  logic signed [   WORK_W-1:0] diff_i;
  logic signed [   WORK_W-1:0] diff_q;
  logic signed [PRODUCT_W-1:0] diff_i_cos;
  logic signed [PRODUCT_W-1:0] diff_i_sin;
  logic signed [PRODUCT_W-1:0] diff_q_cos;
  logic signed [PRODUCT_W-1:0] diff_q_sin;
  logic signed [    SUM_W-1:0] turned_i;
  logic signed [    SUM_W-1:0] turned_q;
  logic signed [   WORK_W-1:0] rotated_i;
  logic signed [   WORK_W-1:0] rotated_q;

  logic        [ BRANCH_W-1:0] port_addr;
  logic signed [   WORK_W-1:0] port_i;
  logic signed [   WORK_W-1:0] port_q;

  // Round a branch sum to the FFT word on first use
  function automatic logic signed [WORK_W-1:0] load_word(input logic signed [WORK_W-1:0] value,
                                                         input logic first_stage);
    if (first_stage) begin
      return (value + ROUND_HALF) >>> LOAD_SHIFT;
    end
    return value;
  endfunction

  // Round an FFT word to the channel sample, saturating
  function automatic logic signed [CHAN_SAMPLE_W-1:0] out_word(
      input logic signed [WORK_W-1:0] value);
    logic signed [WORK_W-1:0] rounded;
    rounded = (value + ROUND_HALF) >>> OUT_SHIFT;
    if (rounded > OUT_MAX) begin
      return CHAN_SAMPLE_W'(OUT_MAX);
    end
    if (rounded < OUT_MIN) begin
      return CHAN_SAMPLE_W'(OUT_MIN);
    end
    return CHAN_SAMPLE_W'(rounded);
  endfunction

  // Run the stages once the last product is summed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= FFT_IDLE;
      stage     <= '0;
      slot      <= '0;
      out_index <= '0;
    end else begin
      case (state)
        FFT_IDLE: begin
          if (mac_valid && mac_last) begin
            state <= FFT_BUTTERFLY;
            stage <= '0;
            slot  <= '0;
          end
        end
        FFT_BUTTERFLY: begin
          if (slot == SLOT_W'(STAGE_CYCLES - 1)) begin
            slot <= '0;
            if (stage == STAGE_W'(STAGES - 1)) begin
              state     <= FFT_OUTPUT;
              out_index <= '0;
            end else begin
              stage <= stage + 1'b1;
            end
          end else begin
            slot <= slot + 1'b1;
          end
        end
        FFT_OUTPUT: begin
          out_index <= out_index + 1'b1;
          if (out_index == BRANCH_W'(BRANCHES - 1)) begin
            state <= FFT_IDLE;
          end
        end
        default: state <= FFT_IDLE;
      endcase
    end
  end

  // Pair the words of each butterfly, decimation in frequency
  assign issue = (state == FFT_BUTTERFLY) && (slot < SLOT_W'(BUTTERFLIES));

  always_comb begin
    logic [BRANCH_W-1:0] span;
    logic [BRANCH_W-1:0] position;
    logic [BRANCH_W-1:0] group;
    span          = BRANCH_W'(BUTTERFLIES) >> stage;
    position      = slot & (span - 1'b1);
    group         = slot >> (STAGE_W'(STAGES - 1) - stage);
    upper_addr    = BRANCH_W'(group << (STAGE_W'(STAGES) - stage)) | position;
    lower_addr    = upper_addr + span;
    twiddle_index = PHASE_W'(position) << (stage + 1'b1);
  end

  // Share one read port between the upper word and the outputs
  assign port_addr = (state == FFT_OUTPUT) ? out_index : upper_addr;

  assign port_i = work_i[port_addr];
  assign port_q = work_q[port_addr];

  // Read the pair and its twiddle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bf_valid <= '0;
    end else begin
      bf_valid <= {bf_valid[4:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    upper_i        <= load_word(port_i, stage == '0);
    upper_q        <= load_word(port_q, stage == '0);
    lower_i        <= load_word(work_i[lower_addr], stage == '0);
    lower_q        <= load_word(work_q[lower_addr], stage == '0);
    twiddle_cos[1] <= rotation_cos(twiddle_index);
    twiddle_sin[1] <= rotation_sin(twiddle_index);
    bf_upper[1]    <= upper_addr;
    bf_lower[1]    <= lower_addr;
    for (int unsigned s = 2; s <= 5; s++) begin
      bf_upper[s] <= bf_upper[s-1];
      bf_lower[s] <= bf_lower[s-1];
    end
  end

  // Add and subtract
  always_ff @(posedge clk) begin
    sum_i[2]       <= upper_i + lower_i;
    sum_q[2]       <= upper_q + lower_q;
    diff_i         <= upper_i - lower_i;
    diff_q         <= upper_q - lower_q;
    twiddle_cos[2] <= twiddle_cos[1];
    twiddle_sin[2] <= twiddle_sin[1];
    for (int unsigned s = 3; s <= 5; s++) begin
      sum_i[s] <= sum_i[s-1];
      sum_q[s] <= sum_q[s-1];
    end
  end

  // Turn the difference by the twiddle
  wr_mult #(
      .A_W(WORK_W),
      .B_W(COEFF_W)
  ) u_mult_i_cos (
      .clk    (clk),
      .a      (diff_i),
      .b      (twiddle_cos[2]),
      .product(diff_i_cos)
  );

  wr_mult #(
      .A_W(WORK_W),
      .B_W(COEFF_W)
  ) u_mult_i_sin (
      .clk    (clk),
      .a      (diff_i),
      .b      (twiddle_sin[2]),
      .product(diff_i_sin)
  );

  wr_mult #(
      .A_W(WORK_W),
      .B_W(COEFF_W)
  ) u_mult_q_cos (
      .clk    (clk),
      .a      (diff_q),
      .b      (twiddle_cos[2]),
      .product(diff_q_cos)
  );

  wr_mult #(
      .A_W(WORK_W),
      .B_W(COEFF_W)
  ) u_mult_q_sin (
      .clk    (clk),
      .a      (diff_q),
      .b      (twiddle_sin[2]),
      .product(diff_q_sin)
  );

  assign turned_i = SUM_W'(diff_i_cos) + SUM_W'(diff_q_sin) + TWIDDLE_HALF;
  assign turned_q = SUM_W'(diff_q_cos) - SUM_W'(diff_i_sin) + TWIDDLE_HALF;

  always_ff @(posedge clk) begin
    rotated_i <= WORK_W'(turned_i >>> (COEFF_W - 1));
    rotated_q <= WORK_W'(turned_q >>> (COEFF_W - 1));
  end

  // Sum products into the branches
  assign accum_i = mac_first ? WORK_W'(mac_i) : branch_i[mac_branch] + WORK_W'(mac_i);
  assign accum_q = mac_first ? WORK_W'(mac_q) : branch_q[mac_branch] + WORK_W'(mac_q);

  always_ff @(posedge clk) begin
    if (mac_valid) begin
      branch_i[mac_branch] <= accum_i;
      branch_q[mac_branch] <= accum_q;
    end
  end

  // Copy the sums with the last product to the transform words, which frees the branch sums for
  // the next pass while this one is transformed, then write butterflies back in place
  always_ff @(posedge clk) begin
    if (mac_valid && mac_last) begin
      for (int unsigned b = 0; b < BRANCHES; b++) begin
        work_i[b] <= branch_i[b];
        work_q[b] <= branch_q[b];
      end
      work_i[mac_branch] <= accum_i;
      work_q[mac_branch] <= accum_q;
    end else if (bf_valid[5]) begin
      work_i[bf_upper[5]] <= sum_i[5];
      work_q[bf_upper[5]] <= sum_q[5];
      work_i[bf_lower[5]] <= rotated_i;
      work_q[bf_lower[5]] <= rotated_q;
    end
  end

  // Write outputs in channel order from the bit-reversed result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_write <= 1'b0;
      out_last  <= 1'b0;
    end else begin
      out_write <= (state == FFT_OUTPUT);
      out_last  <= (state == FFT_OUTPUT) && (out_index == BRANCH_W'(BRANCHES - 1));
    end
  end

  always_ff @(posedge clk) begin
    out_channel <= {<<{out_index}};
    out_i       <= out_word(port_i);
    out_q       <= out_word(port_q);
  end

endmodule

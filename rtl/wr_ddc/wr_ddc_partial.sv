// Halfband partial sums

module wr_ddc_partial
  import wr_ddc_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,
    input  stage_t                     stage,
    input  logic     [    INDEX_W-1:0] index,
    input  logic                       primed,
    output logic                       read_en,
    output logic     [WORD_ADDR_W-1:0] read_address,
    input  sample_t                    read_data,
    output logic                       write_en,
    output stage_t                     write_stage,
    output partial_t                   write_data,
    output logic                       busy
);

  typedef enum logic [1:0] {
    TERM_CENTER,
    TERM_FIRST,
    TERM_SECOND,
    TERM_LAST
  } term_kind_e;

  localparam int unsigned STEP_W = 4;
  localparam int unsigned PARTIAL_PRODUCT_W = PRESUM_W + wr_ddc_tables_pkg::COEF_W;
  localparam int unsigned CENTER_SHIFT = wr_ddc_tables_pkg::COEF_W - 1;

  // Read sequencer
  logic                                        reading;
  stage_t                                      active_stage;
  logic        [                          2:0] pairs;
  logic        [                  INDEX_W-1:0] active_index;
  logic                                        active_primed;
  logic        [                   STEP_W-1:0] step;
  logic        [                   STEP_W-1:0] last_step;
  term_kind_e                                  step_kind;
  logic        [                          2:0] step_term;
  logic        [                   STEP_W-1:0] step_offset;

  // Returned data, registered before use
  logic                                        data_pending;
  term_kind_e                                  data_kind;
  logic        [                          2:0] data_term;
  logic                                        data_known;
  logic                                        sample_pending;
  term_kind_e                                  sample_kind;
  logic        [                          2:0] sample_term;
  sample_t                                     sample_value;
  sample_t                                     first_sample;

  // Multiply and accumulate
  logic                                        presum_valid;
  logic                                        presum_last;
  logic signed [                 PRESUM_W-1:0] presum_i;
  logic signed [                 PRESUM_W-1:0] presum_q;
  logic signed [wr_ddc_tables_pkg::COEF_W-1:0] coefficient;
  logic        [                          1:0] product_valid;
  logic        [                          1:0] product_last;
  logic signed [        PARTIAL_PRODUCT_W-1:0] product_i;
  logic signed [        PARTIAL_PRODUCT_W-1:0] product_q;
  logic signed [                    ACC_W-1:0] acc_i;
  logic signed [                    ACC_W-1:0] acc_q;
  // verilator lint_off UNUSEDSIGNAL
  // The top bits only copy the sign; the checker asserts that the partial fits its word.
  logic signed [                    ACC_W-1:0] rounded_i;
  logic signed [                    ACC_W-1:0] rounded_q;
  // verilator lint_on UNUSEDSIGNAL

  assign last_step = STEP_W'({pairs, 1'b1});

  // Name the term of each read: the centre tap, the two halves of each symmetric pair, then h[0]
  always_comb begin
    step_term = step[3:1];
    if (step == '0) begin
      step_kind   = TERM_CENTER;
      step_offset = STEP_W'(pairs);
    end else if (step == last_step) begin
      step_kind   = TERM_LAST;
      step_term   = '0;
      step_offset = last_step;
    end else if (step[0]) begin
      step_kind   = TERM_FIRST;
      step_term   = 3'((step + 1'b1) >> 1);
      step_offset = STEP_W'(step_term);
    end else begin
      step_kind   = TERM_SECOND;
      step_offset = last_step - STEP_W'(step_term);
    end
  end

  assign read_en = reading;
  assign read_address = line_address(
      active_stage, step_kind == TERM_CENTER, active_index - INDEX_W'(step_offset)
  );

  // Step through the reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading      <= 1'b0;
      step         <= '0;
      data_pending <= 1'b0;
    end else begin
      data_pending <= reading;
      if (start) begin
        reading <= 1'b1;
        step    <= '0;
      end else if (reading) begin
        reading <= (step != last_step);
        step    <= step + 1'b1;
      end
    end
  end

  // Latch the job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_stage  <= '0;
      pairs         <= '0;
      active_index  <= '0;
      active_primed <= 1'b0;
    end else if (start) begin
      active_stage  <= stage;
      pairs         <= wr_ddc_tables_pkg::stage_pairs(stage);
      active_index  <= index;
      active_primed <= primed;
    end
  end

  // Track each read to its data; samples from before the last clear count as zero
  always_ff @(posedge clk) begin
    if (reading) begin
      data_kind  <= step_kind;
      data_term  <= step_term;
      data_known <= active_primed || (active_index >= INDEX_W'(step_offset));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_pending <= 1'b0;
    end else begin
      sample_pending <= data_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (data_pending) begin
      sample_kind  <= data_kind;
      sample_term  <= data_term;
      sample_value <= data_known ? read_data : '0;
    end
  end

  // Seed with the centre tap, pre-add pairs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      presum_valid <= 1'b0;
      presum_last  <= 1'b0;
    end else begin
      presum_valid <= sample_pending && (sample_kind == TERM_SECOND || sample_kind == TERM_LAST);
      presum_last  <= sample_pending && (sample_kind == TERM_LAST);
    end
  end

  always_ff @(posedge clk) begin
    if (sample_pending && sample_kind == TERM_FIRST) begin
      first_sample <= sample_value;
    end
    if (sample_pending && sample_kind == TERM_SECOND) begin
      presum_i    <= PRESUM_W'(first_sample.i) + PRESUM_W'(sample_value.i);
      presum_q    <= PRESUM_W'(first_sample.q) + PRESUM_W'(sample_value.q);
      coefficient <= wr_ddc_tables_pkg::coefficient(active_stage, sample_term);
    end else if (sample_pending && sample_kind == TERM_LAST) begin
      presum_i    <= PRESUM_W'(sample_value.i);
      presum_q    <= PRESUM_W'(sample_value.q);
      coefficient <= wr_ddc_tables_pkg::coefficient(active_stage, 3'd0);
    end
  end

  // Accumulate; the centre tap arrives before the first product
  always_ff @(posedge clk) begin
    if (sample_pending && sample_kind == TERM_CENTER) begin
      acc_i <= ACC_W'(sample_value.i) <<< CENTER_SHIFT;
      acc_q <= ACC_W'(sample_value.q) <<< CENTER_SHIFT;
    end else if (product_valid[1]) begin
      acc_i <= acc_i + ACC_W'(product_i);
      acc_q <= acc_q + ACC_W'(product_q);
    end
  end


  wr_mult #(
      .A_W(PRESUM_W),
      .B_W(wr_ddc_tables_pkg::COEF_W)
  ) u_mult_i (
      .clk    (clk),
      .a      (presum_i),
      .b      (coefficient),
      .product(product_i)
  );

  wr_mult #(
      .A_W(PRESUM_W),
      .B_W(wr_ddc_tables_pkg::COEF_W)
  ) u_mult_q (
      .clk    (clk),
      .a      (presum_q),
      .b      (coefficient),
      .product(product_q)
  );

  // Follow products out of the multiplier
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= '0;
      product_last  <= '0;
      write_en      <= 1'b0;
    end else begin
      product_valid <= {product_valid[0], presum_valid};
      product_last  <= {product_last[0], presum_last};
      write_en      <= product_last[1];
    end
  end

  // Round the sum to the stored partial
  assign rounded_i = (acc_i + ACC_W'(2 ** (PARTIAL_SHIFT - 1))) >>> PARTIAL_SHIFT;
  assign rounded_q = (acc_q + ACC_W'(2 ** (PARTIAL_SHIFT - 1))) >>> PARTIAL_SHIFT;
  assign write_data.i = rounded_i[PARTIAL_W-1:0];
  assign write_data.q = rounded_q[PARTIAL_W-1:0];
  assign write_stage = active_stage;

  assign busy = reading || data_pending || sample_pending || presum_valid || (|product_valid) || write_en;

endmodule

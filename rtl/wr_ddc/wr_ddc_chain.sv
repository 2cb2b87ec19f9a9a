// Halfband final terms, stage by stage

module wr_ddc_chain
  import wr_ddc_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       load,
    input  sample_t                    mixed,
    input  logic     [            2:0] finals,
    input  stage_t                     odd_stage,
    input  stage_t                     track_stage,
    input  logic     [    COUNT_W-1:0] count,
    output logic                       write_en,
    output logic     [WORD_ADDR_W-1:0] write_address,
    output sample_t                    write_data,
    output logic                       read_en,
    output stage_t                     read_stage,
    input  partial_t                   read_data,
    output sample_t                    search_sample,
    output sample_t                    track_sample,
    output logic                       busy
);

  localparam int unsigned CHAIN_PRODUCT_W = STAGE_W + wr_ddc_tables_pkg::COEF_W;
  localparam int unsigned ROUND_SHIFT = wr_ddc_tables_pkg::COEF_W;

  logic                                        active;
  stage_t                                      stage;
  logic        [                          1:0] step;
  sample_t                                     stage_input;
  logic                                        final_step;
  logic                                        odd_step;
  logic        [                  INDEX_W-1:0] index;
  logic signed [wr_ddc_tables_pkg::COEF_W-1:0] coefficient;
  logic signed [          CHAIN_PRODUCT_W-1:0] product_i;
  logic signed [          CHAIN_PRODUCT_W-1:0] product_q;
  logic signed [                    ACC_W-1:0] sum_i;
  logic signed [                    ACC_W-1:0] sum_q;
  sample_t                                     stage_output;
  partial_t                                    partial;

  // Each stage takes three cycles: issue, multiply, add the stored partial
  assign final_step = active && (step == 2'd0) && (stage <= stage_t'(finals));
  assign odd_step   = active && (step == 2'd0) && (stage > stage_t'(finals));
  assign index      = INDEX_W'(count >> stage);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      stage  <= '0;
      step   <= '0;
    end else if (load) begin
      active <= 1'b1;
      stage  <= 3'd1;
      step   <= '0;
    end else if (active) begin
      if (odd_step) begin
        active <= 1'b0;
      end else if (step == 2'd2) begin
        step   <= '0;
        stage  <= stage + 1'b1;
        active <= (stage != stage_t'(finals)) || (odd_stage != '0);
      end else begin
        step <= step + 1'b1;
      end
    end
  end

  // Store the stage input in its even or odd delay line
  assign write_en      = final_step || odd_step;
  assign write_address = line_address(stage, odd_step, index);
  assign write_data    = stage_input;

  // Fetch the partial sum formed on the stage's previous input
  assign read_en       = final_step;
  assign read_stage    = stage;

  // Register the partial a cycle after the read
  always_ff @(posedge clk) begin
    if (active && step == 2'd1) begin
      partial <= read_data;
    end
  end

  // Fetch h[0] of the next stage ahead of its multiply
  always_ff @(posedge clk) begin
    if (load) begin
      coefficient <= wr_ddc_tables_pkg::coefficient(3'd1, 3'd0);
    end else if (active && step == 2'd2) begin
      coefficient <= wr_ddc_tables_pkg::coefficient(stage + 1'b1, 3'd0);
    end
  end

  // Multiply the newest sample by h[0]

  wr_mult #(
      .A_W(STAGE_W),
      .B_W(wr_ddc_tables_pkg::COEF_W)
  ) u_mult_i (
      .clk    (clk),
      .a      (stage_input.i),
      .b      (coefficient),
      .product(product_i)
  );

  wr_mult #(
      .A_W(STAGE_W),
      .B_W(wr_ddc_tables_pkg::COEF_W)
  ) u_mult_q (
      .clk    (clk),
      .a      (stage_input.q),
      .b      (coefficient),
      .product(product_q)
  );

  // Add the partial and round to the stage width
  assign sum_i = ((ACC_W'(partial.i) <<< PARTIAL_SHIFT) + ACC_W'(product_i)
                  + ACC_W'(2 ** (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;
  assign sum_q = ((ACC_W'(partial.q) <<< PARTIAL_SHIFT) + ACC_W'(product_q)
                  + ACC_W'(2 ** (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;
  assign stage_output.i = clamp_sample(sum_i);
  assign stage_output.q = clamp_sample(sum_q);

  // Pass each output on and keep the taps
  always_ff @(posedge clk) begin
    if (load) begin
      stage_input <= mixed;
    end else if (active && step == 2'd2) begin
      stage_input <= stage_output;
      if (stage == 3'd4) begin
        search_sample <= stage_output;
      end
      if (stage == track_stage) begin
        track_sample <= stage_output;
      end
    end
  end

  assign busy = active;

endmodule

// Channelizer polyphase filter pass

module wr_chan_filter
  import wr_pkg::*;
  import wr_chan_tables_pkg::*;
#(
    parameter int unsigned HISTORY_DEPTH = 384,
    parameter int unsigned HISTORY_ADDR_W = 9,
    parameter int unsigned BRANCHES = 32,
    parameter int unsigned BRANCH_W = 5,
    parameter int unsigned MAC_W = 20
) (
    input logic clk,
    input logic rst_n,

    // Pass request
    input logic                      start,
    input logic [HISTORY_ADDR_W-1:0] start_addr,
    input logic [      BRANCH_W-1:0] start_branch,
    input logic [HISTORY_ADDR_W-1:0] unwritten,

    // History read, yielding to writes
    input  logic                      write_busy,
    output logic                      reading,
    output logic [HISTORY_ADDR_W-1:0] reads,
    output logic                      read_enable,
    output logic [HISTORY_ADDR_W-1:0] read_addr,
    input  logic [    2*SAMPLE_W-1:0] read_data,

    // Products for the branch sums
    output logic                       mac_valid,
    output logic                       mac_first,
    output logic                       mac_last,
    output logic        [BRANCH_W-1:0] mac_branch,
    output logic signed [   MAC_W-1:0] mac_i,
    output logic signed [   MAC_W-1:0] mac_q
);

  localparam int unsigned COEFF_W = 16;
  localparam int unsigned PRODUCT_W = SAMPLE_W + COEFF_W;
  localparam int unsigned DROP_W = PRODUCT_W - MAC_W;
  localparam int unsigned TAP_INDEX_W = 8;
  localparam logic [HISTORY_ADDR_W-1:0] LAST_ADDR = HISTORY_ADDR_W'(HISTORY_DEPTH - 1);
  localparam logic [HISTORY_ADDR_W-1:0] LAST_READ = HISTORY_ADDR_W'(HISTORY_DEPTH - 1);
  localparam logic [HISTORY_ADDR_W-1:0] HALF_TAPS = HISTORY_ADDR_W'(HISTORY_DEPTH / 2);
  localparam logic signed [PRODUCT_W-1:0] ROUND_HALF = PRODUCT_W'(1 << (DROP_W - 1));

  logic        [      BRANCH_W-1:0] branch;
  logic        [HISTORY_ADDR_W-1:0] unwritten_reads;
  logic        [   TAP_INDEX_W-1:0] tap_index;

  logic        [               4:1] valid;
  logic        [               4:1] first;
  logic        [               4:1] last;
  logic        [      BRANCH_W-1:0] branch_stage    [4:1];
  logic                             masked;
  logic signed [       COEFF_W-1:0] coeff;
  logic signed [       COEFF_W-1:0] coeff_operand;
  logic signed [      SAMPLE_W-1:0] operand_i;
  logic signed [      SAMPLE_W-1:0] operand_q;
  logic signed [     PRODUCT_W-1:0] product_i;
  logic signed [     PRODUCT_W-1:0] product_q;

  // Read the history oldest sample first
  assign read_enable = reading && !write_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading <= 1'b0;
      reads   <= '0;
    end else if (start) begin
      reading <= 1'b1;
      reads   <= '0;
    end else if (read_enable) begin
      reads <= reads + 1'b1;
      if (reads == LAST_READ) begin
        reading <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      read_addr       <= start_addr;
      branch          <= start_branch;
      unwritten_reads <= unwritten;
    end else if (read_enable) begin
      read_addr <= (read_addr == LAST_ADDR) ? '0 : read_addr + 1'b1;
      branch    <= branch + 1'b1;
    end
  end

  // Fold the symmetric prototype onto its first half
  assign tap_index = TAP_INDEX_W'((reads < HALF_TAPS) ? reads : LAST_READ - reads);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[3:1], read_enable};
    end
  end

  always_ff @(posedge clk) begin
    if (read_enable) begin
      first[1]        <= (reads < HISTORY_ADDR_W'(BRANCHES));
      last[1]         <= (reads == LAST_READ);
      branch_stage[1] <= branch;
      masked          <= (reads < unwritten_reads);
      coeff           <= prototype_tap(tap_index);
    end
    first[4:2]      <= first[3:1];
    last[4:2]       <= last[3:1];
    branch_stage[2] <= branch_stage[1];
    branch_stage[3] <= branch_stage[2];
    branch_stage[4] <= branch_stage[3];
  end

  // Slots never written since reset read as zero
  always_ff @(posedge clk) begin
    operand_i     <= masked ? '0 : read_data[0+:SAMPLE_W];
    operand_q     <= masked ? '0 : read_data[SAMPLE_W+:SAMPLE_W];
    coeff_operand <= coeff;
  end

  // Multiply by the tap
  wr_mult #(
      .A_W(SAMPLE_W),
      .B_W(COEFF_W)
  ) u_mult_i (
      .clk    (clk),
      .a      (operand_i),
      .b      (coeff_operand),
      .product(product_i)
  );

  wr_mult #(
      .A_W(SAMPLE_W),
      .B_W(COEFF_W)
  ) u_mult_q (
      .clk    (clk),
      .a      (operand_q),
      .b      (coeff_operand),
      .product(product_q)
  );

  // Round the product to eight fraction bits of the output scale
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mac_valid <= 1'b0;
    end else begin
      mac_valid <= valid[4];
    end
  end

  always_ff @(posedge clk) begin
    mac_first  <= first[4];
    mac_last   <= last[4];
    mac_branch <= branch_stage[4];
    mac_i      <= MAC_W'((product_i + ROUND_HALF) >>> DROP_W);
    mac_q      <= MAC_W'((product_q + ROUND_HALF) >>> DROP_W);
  end

endmodule

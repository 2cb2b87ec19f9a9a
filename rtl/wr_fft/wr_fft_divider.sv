// Sequential restoring divider, one quotient bit a cycle

module wr_fft_divider #(
    parameter int unsigned NUMERATOR_W   = 32,
    parameter int unsigned DENOMINATOR_W = 16
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic [  NUMERATOR_W-1:0] numerator,
    input  logic [DENOMINATOR_W-1:0] denominator,
    output logic                     done,
    output logic [  NUMERATOR_W-1:0] quotient
);

  localparam int unsigned SHIFTED_W = DENOMINATOR_W + 1;
  localparam int unsigned COUNT_W = $clog2(NUMERATOR_W + 1);

  logic [DENOMINATOR_W-1:0] divisor;
  logic [DENOMINATOR_W-1:0] remainder;
  logic [      COUNT_W-1:0] count;
  logic                     running;
  logic [    SHIFTED_W-1:0] shifted;

  assign shifted = {remainder, quotient[NUMERATOR_W-1]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      divisor   <= '0;
      remainder <= '0;
      count     <= '0;
      running   <= 1'b0;
      done      <= 1'b0;
      quotient  <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        divisor   <= denominator;
        remainder <= '0;
        quotient  <= numerator;
        count     <= COUNT_W'(NUMERATOR_W);
        running   <= 1'b1;
      end else if (running) begin
        // Shift in the next numerator bit and subtract where the divisor fits
        if (shifted >= SHIFTED_W'(divisor)) begin
          remainder <= DENOMINATOR_W'(shifted - SHIFTED_W'(divisor));
          quotient  <= {quotient[NUMERATOR_W-2:0], 1'b1};
        end else begin
          remainder <= DENOMINATOR_W'(shifted);
          quotient  <= {quotient[NUMERATOR_W-2:0], 1'b0};
        end
        count <= count - 1'b1;
        if (count == COUNT_W'(1)) begin
          running <= 1'b0;
          done    <= 1'b1;
        end
      end
    end
  end

endmodule

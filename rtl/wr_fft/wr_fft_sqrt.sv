// Sequential integer square root, one root bit a cycle

module wr_fft_sqrt #(
    parameter int unsigned ROOT_W = 16
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                start,
    input  logic [2*ROOT_W-1:0] radicand,
    output logic                done,
    output logic [  ROOT_W-1:0] root
);

  localparam int unsigned REMAINDER_W = ROOT_W + 1;
  localparam int unsigned TRIAL_W = ROOT_W + 3;
  localparam int unsigned COUNT_W = $clog2(ROOT_W + 1);

  logic [   2*ROOT_W-1:0] rest;
  logic [REMAINDER_W-1:0] remainder;
  logic [    COUNT_W-1:0] count;
  logic                   running;
  logic [    TRIAL_W-1:0] shifted;
  logic [    TRIAL_W-1:0] trial;

  // The remainder stays below 2 x root + 1, so it fits ROOT_W + 1 bits between steps
  assign shifted = {remainder, rest[2*ROOT_W-1-:2]};
  assign trial   = TRIAL_W'({root, 2'b01});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rest      <= '0;
      remainder <= '0;
      count     <= '0;
      running   <= 1'b0;
      done      <= 1'b0;
      root      <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        rest      <= radicand;
        remainder <= '0;
        root      <= '0;
        count     <= COUNT_W'(ROOT_W);
        running   <= 1'b1;
      end else if (running) begin
        // Take one root bit from the next two radicand bits
        rest <= rest << 2;
        if (shifted >= trial) begin
          remainder <= REMAINDER_W'(shifted - trial);
          root      <= {root[ROOT_W-2:0], 1'b1};
        end else begin
          remainder <= REMAINDER_W'(shifted);
          root      <= {root[ROOT_W-2:0], 1'b0};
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

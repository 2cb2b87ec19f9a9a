// Self-test stub

module tb_selftest (
    input  logic       clk,
    input  logic       rst_n,
    output logic [7:0] count
);

  // Give the C++ self test a model to link against
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + 8'd1;
    end
  end

endmodule

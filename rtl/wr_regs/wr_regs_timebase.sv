// Timebase and PPS capture

module wr_regs_timebase
  import wr_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    pps,
    input  logic [             7:0] step_ns,
    input  logic [STAMP_FRAC_W-1:0] step_frac,
    input  logic [     STAMP_W-1:0] load_value,
    input  logic                    arm_write,
    input  logic                    arm_value,
    input  logic                    now_low_read,
    output logic [     STAMP_W-1:0] timebase,
    output logic                    load_armed,
    output logic [     STAMP_W-1:0] pps_capture,
    output logic [            31:0] now_high_capture,
    output logic                    pps_edge
);

  logic [STAMP_FRAC_W-1:0] timebase_frac;
  logic                    pps_synced;
  logic                    pps_previous;

  // Synchronize PPS and find its rising edge
  // Both flops and pps_previous reset high, so a pps held high through reset is not a rise.
  wr_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_pps_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (pps),
      .q    (pps_synced)
  );

  assign pps_edge = pps_synced && !pps_previous;

  // Step or load the timebase, and capture it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pps_previous <= 1'b1;
      timebase <= '0;
      timebase_frac <= '0;
      load_armed <= 1'b0;
      pps_capture <= '0;
      now_high_capture <= '0;
    end else begin
      pps_previous <= pps_synced;
      if (pps_edge && load_armed) begin
        timebase <= load_value;
        timebase_frac <= '0;
      end else begin
        {timebase, timebase_frac} <= {timebase, timebase_frac} +
            {{(STAMP_W - 8) {1'b0}}, step_ns, step_frac};
      end
      if (pps_edge) begin
        pps_capture <= timebase;
      end
      if (pps_edge && load_armed) begin
        load_armed <= 1'b0;
      end else if (arm_write) begin
        load_armed <= arm_value;
      end
      if (now_low_read) begin
        now_high_capture <= timebase[63:32];
      end
    end
  end

endmodule

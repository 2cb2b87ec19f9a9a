// Lane power at the peak of P

module wr_fft_lane_peak
  import wr_pkg::*;
  import wr_fft_pkg::*;
(
    input logic clk,

    // Second pass of a combined window
    input logic               enable,
    input logic [POWER_W-1:0] power,
    input logic               track,
    input logic               first_bin,
    input logic               new_peak,
    input logic               capture_right,

    // Neighbours of a peak at either end of the spectrum
    input logic fixup,
    input logic peak_at_first,

    // Floor of the lane without the peak bins
    input  logic             measure,
    input  logic [SUM_W-1:0] lane_sum,
    input  logic             left_in_range,
    input  logic             right_in_range,
    output logic [SUM_W-1:0] floor_sum
);

  logic [POWER_W-1:0] delayed       [WEIGHT_LATENCY];
  logic [POWER_W-1:0] tracked;
  logic [POWER_W-1:0] previous_power;
  logic [POWER_W-1:0] first_power;
  logic [POWER_W-1:0] peak;
  logic [POWER_W-1:0] left;
  logic [POWER_W-1:0] right;

  // Delay the lane's power to the weighted power of the same bin
  always_ff @(posedge clk) begin
    if (enable) begin
      delayed[0] <= power;
      for (int depth = 1; depth < WEIGHT_LATENCY; depth++) begin
        delayed[depth] <= delayed[depth-1];
      end
    end
  end

  assign tracked = delayed[WEIGHT_LATENCY-1];

  // Follow the peak and neighbours that the engine takes from P
  always_ff @(posedge clk) begin
    if (track) begin
      previous_power <= tracked;
      if (first_bin) begin
        first_power <= tracked;
      end
      if (new_peak) begin
        peak <= tracked;
        left <= previous_power;
      end else if (capture_right) begin
        right <= tracked;
      end
    end
    if (fixup) begin
      if (peak_at_first) begin
        left <= previous_power;
      end
      if (capture_right) begin
        right <= first_power;
      end
    end
  end

  // Register the floor, so that the level's alignment starts from a flop
  always_ff @(posedge clk) begin
    if (measure) begin
      floor_sum <= lane_sum - SUM_W'(peak) - (left_in_range ? SUM_W'(left) : '0) -
                   (right_in_range ? SUM_W'(right) : '0);
    end
  end

endmodule

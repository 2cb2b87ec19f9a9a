// Aided bins and their peak

module wr_fft_aided_peak
  import wr_pkg::*;
  import wr_fft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Aided settings of the job, registered as bounds during the load
    input logic                   setup,
    input logic                   active,
    input logic [      NCO_W-1:0] frequency,
    input logic [AID_RANGE_W-1:0] range,
    input logic [ FFT_LOG2_W-1:0] log2_points,

    // Bin being issued
    input  logic [POINT_W-1:0] bin,
    input  logic               bin_in_range,
    output logic               bin_aided,

    // Post pass, in step with the engine's own peak
    input logic               clear,
    input logic               track,
    input logic [POINT_W-1:0] track_bin,
    input logic               track_aided,
    input logic [POWER_W-1:0] power,
    input logic [POWER_W-1:0] previous_power,
    input logic               fixup,
    input logic [POWER_W-1:0] first_power,

    output logic               found,
    output logic [POINT_W-1:0] peak_bin,
    output logic [POWER_W-1:0] peak,
    output logic [POWER_W-1:0] left,
    output logic [POWER_W-1:0] right
);

  localparam int unsigned INDEX_W = 16;

  logic signed [  NCO_W:0] rounded;
  // The centre lies within +/-2^14 bins, so the upper bits only repeat its sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [  NCO_W:0] centre_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [INDEX_W-1:0] centre;
  logic signed [INDEX_W-1:0] half_width;
  logic signed [INDEX_W-1:0] low;
  logic signed [INDEX_W-1:0] high;
  logic signed [INDEX_W-1:0] index;
  logic        [  POINT_W:0] points;
  logic                      capture_right;
  logic                      new_peak;

  // Centre bin, round(frequency x N / 2^28) with a half rounded up
  assign rounded = $signed({frequency[NCO_W-1], frequency}) +
                   ((NCO_W + 1)'(1) << (5'd27 - 5'(log2_points)));
  assign centre_wide = rounded >>> (5'd28 - 5'(log2_points));
  assign centre = centre_wide[INDEX_W-1:0];
  assign half_width = INDEX_W'(range >> (4'(FFT_MAX_LOG2) - log2_points));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low  <= '0;
      high <= '0;
    end else if (setup) begin
      low  <= centre - half_width;
      high <= centre + half_width;
    end
  end

  // Frequency index of the bin: k below N/2, k - N above
  assign points = (POINT_W + 1)'(1) << log2_points;
  assign index = (POINT_W'(bin) >= POINT_W'(points >> 1)) ?
                 INDEX_W'(bin) - INDEX_W'(points) : INDEX_W'(bin);
  assign bin_aided = active && bin_in_range && (index >= low) && (index <= high);

  // Running peak of the aided bins, the lowest bin on a tie
  assign new_peak = track_aided && (!found || (power > peak));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found         <= 1'b0;
      capture_right <= 1'b0;
      peak_bin      <= '0;
      peak          <= '0;
      left          <= '0;
      right         <= '0;
    end else if (clear) begin
      found         <= 1'b0;
      capture_right <= 1'b0;
    end else begin
      if (track) begin
        if (new_peak) begin
          found         <= 1'b1;
          peak_bin      <= track_bin;
          peak          <= power;
          left          <= previous_power;
          capture_right <= 1'b1;
        end else if (capture_right) begin
          right         <= power;
          capture_right <= 1'b0;
        end
      end

      // Wrap the neighbours of a peak at either end of the spectrum
      if (fixup) begin
        if (found && (peak_bin == '0)) begin
          left <= previous_power;
        end
        if (capture_right) begin
          right         <= first_power;
          capture_right <= 1'b0;
        end
      end
    end
  end

endmodule

// Threshold test, frequency interpolation and detection result

module wr_fft_finish
  import wr_pkg::*;
  import wr_fft_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               summary_valid,
    output logic               summary_ready,
    input  fft_summary_t       summary,
           wr_detect_if.source detections,
    output logic               busy
);

  localparam int unsigned ROOT_W = POWER_W / 2;
  localparam int unsigned RATIO_W = ROOT_W + FRACTION_W;
  localparam int unsigned LEFT_W = POWER_W + COUNT_W;
  localparam int unsigned RIGHT_W = 16 + SUM_W;
  localparam int unsigned COMPARE_W = RIGHT_W + 1;
  localparam int unsigned MULTIPLY_CYCLES = 3;

  typedef enum logic [2:0] {
    FS_IDLE,
    FS_FLOOR,
    FS_MEASURE,
    FS_FRACTION,
    FS_WAIT,
    FS_OUTPUT
  } finish_state_e;

  finish_state_e               state;
  // The range sum and count are used on entry, to form the floor, and not held
  /* verilator lint_off UNUSEDSIGNAL */
  fft_summary_t                held;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [  SUM_W-1:0] floor_sum;
  logic          [COUNT_W-1:0] floor_count;

  assign summary_ready = (state == FS_IDLE);
  assign busy          = (state != FS_IDLE);

  // Cross-multiplied threshold test over two register stages
  logic [ LEFT_W-1:0] left_product [2];
  logic [RIGHT_W-1:0] right_product[2];
  logic               hit;

  always_ff @(posedge clk) begin
    left_product[0]  <= LEFT_W'(held.peak) * LEFT_W'(floor_count);
    right_product[0] <= RIGHT_W'(held.threshold) * RIGHT_W'(floor_sum);
    left_product[1]  <= left_product[0];
    right_product[1] <= right_product[0];
  end

  assign hit = (COMPARE_W'(left_product[1]) << 8) > COMPARE_W'(right_product[1]);

  // Magnitudes of the peak and its neighbours
  logic              roots_start;
  logic [       2:0] roots_done;
  logic [ROOT_W-1:0] root_peak;
  logic [ROOT_W-1:0] root_left;
  logic [ROOT_W-1:0] root_right;

  wr_fft_sqrt #(
      .ROOT_W(ROOT_W)
  ) u_sqrt_peak (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (roots_start),
      .radicand(held.peak),
      .done    (roots_done[0]),
      .root    (root_peak)
  );

  wr_fft_sqrt #(
      .ROOT_W(ROOT_W)
  ) u_sqrt_left (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (roots_start),
      .radicand(held.left),
      .done    (roots_done[1]),
      .root    (root_left)
  );

  wr_fft_sqrt #(
      .ROOT_W(ROOT_W)
  ) u_sqrt_right (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (roots_start),
      .radicand(held.right),
      .done    (roots_done[2]),
      .root    (root_right)
  );

  // Offset from the peak bin: the larger neighbour over itself plus the peak
  logic               fraction_start;
  logic               fraction_done;
  logic               toward_right;
  logic [ ROOT_W-1:0] neighbour;
  logic [   ROOT_W:0] fraction_denominator;
  // The quotient is at most 1.0, so its upper bits stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RATIO_W-1:0] fraction_quotient;
  /* verilator lint_on UNUSEDSIGNAL */

  assign toward_right         = (root_right >= root_left);
  assign neighbour            = toward_right ? root_right : root_left;
  assign fraction_denominator = (ROOT_W + 1)'(root_peak) + (ROOT_W + 1)'(neighbour);

  wr_fft_divider #(
      .NUMERATOR_W  (RATIO_W),
      .DENOMINATOR_W(ROOT_W + 1)
  ) u_fraction (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (fraction_start),
      .numerator  ({neighbour, FRACTION_W'(0)}),
      .denominator(fraction_denominator),
      .done       (fraction_done),
      .quotient   (fraction_quotient)
  );

  // Mean of the floor bins
  logic             floor_start;
  logic             floor_done;
  logic [SUM_W-1:0] floor_quotient;

  wr_fft_divider #(
      .NUMERATOR_W  (SUM_W),
      .DENOMINATOR_W(COUNT_W)
  ) u_floor (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (floor_start),
      .numerator  (floor_sum),
      .denominator(floor_count),
      .done       (floor_done),
      .quotient   (floor_quotient)
  );

  // Peak frequency as an NCO word: (bin + fraction) x 2^(28 - log2 N)
  logic signed [31:0] signed_bin;
  logic signed [31:0] fraction;
  logic signed [31:0] bin_fraction;
  logic [POINT_W-1:0] half_points;

  assign half_points = POINT_W'((12'd1 << held.log2_points) >> 1);
  assign signed_bin   = (held.peak_bin >= half_points) ?
                        32'(held.peak_bin) - (32'sd1 <<< held.log2_points) : 32'(held.peak_bin);
  assign fraction     = (fraction_denominator == '0) ? 32'sd0 :
                        toward_right ? 32'(fraction_quotient[FRACTION_W:0]) :
                        -32'(fraction_quotient[FRACTION_W:0]);
  assign bin_fraction = (signed_bin <<< FRACTION_W) + fraction;

  // Sequencing
  logic [1:0] multiply_count;
  logic       floor_ready;
  logic [2:0] roots_ready;
  logic       measured;

  assign roots_start    = (state == FS_FLOOR);
  assign floor_start    = (state == FS_FLOOR);
  assign fraction_start = (state == FS_MEASURE) && (roots_ready | roots_done) == 3'b111;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state             <= FS_IDLE;
      held              <= '0;
      floor_sum         <= '0;
      floor_count       <= '0;
      multiply_count    <= '0;
      floor_ready       <= 1'b0;
      roots_ready       <= '0;
      measured          <= 1'b0;
      detections.valid  <= 1'b0;
      detections.result <= '0;
    end else begin
      if (floor_done) begin
        floor_ready <= 1'b1;
      end
      case (state)
        FS_IDLE: begin
          if (summary_valid) begin
            state <= FS_FLOOR;
            held <= summary;
            // Leave the peak and its in-range neighbours out of the floor
            floor_sum <= summary.range_sum - SUM_W'(summary.peak) -
                         (summary.left_in_range ? SUM_W'(summary.left) : '0) -
                         (summary.right_in_range ? SUM_W'(summary.right) : '0);
            floor_count <= summary.range_count - 1'b1 - COUNT_W'(summary.left_in_range) -
                           COUNT_W'(summary.right_in_range);
          end
        end

        FS_FLOOR: begin
          state          <= FS_MEASURE;
          multiply_count <= '0;
          floor_ready    <= 1'b0;
          roots_ready    <= '0;
          measured       <= 1'b0;
        end

        FS_MEASURE: begin
          if (multiply_count != 2'(MULTIPLY_CYCLES)) begin
            multiply_count <= multiply_count + 1'b1;
          end
          if (multiply_count == 2'(MULTIPLY_CYCLES - 1)) begin
            measured <= hit;
          end
          roots_ready <= roots_ready | roots_done;
          if (fraction_start) begin
            state <= FS_FRACTION;
          end
        end

        FS_FRACTION: begin
          if (fraction_done) begin
            state <= FS_WAIT;
          end
        end

        FS_WAIT: begin
          if (floor_ready || floor_done) begin
            state <= FS_OUTPUT;
            detections.valid <= 1'b1;
            detections.result.channel <= held.channel;
            detections.result.epoch <= held.epoch;
            detections.result.hit <= measured;
            detections.result.nco_word <= 32'(bin_fraction <<< (4'd12 - held.log2_points));
            detections.result.peak <= held.peak;
            detections.result.floor_level  <= (floor_count == '0) ? '0 :
                                              (floor_quotient > SUM_W'(32'hFFFF_FFFF)) ?
                                              32'hFFFF_FFFF : floor_quotient[PEAK_W-1:0];
            detections.result.exponent <= held.exponent;
            detections.result.window_frame <= held.end_frame;
            detections.result.window_stamp <= held.end_stamp;
          end
        end

        FS_OUTPUT: begin
          if (detections.ready) begin
            state            <= FS_IDLE;
            detections.valid <= 1'b0;
          end
        end

        default: state <= FS_IDLE;
      endcase
    end
  end

endmodule

// Threshold test, frequency interpolation and detection result

module wr_fft_finish
  import wr_pkg::*;
  import wr_fft_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               summary_valid,
    output logic                               summary_ready,
    input  fft_summary_t                       summary,
    input  logic                               clear_valid,
    input  logic               [CHANNEL_W-1:0] clear_channel,
           wr_detect_if.source                 detections,
    output logic                               busy
);

  localparam int unsigned ROOT_W = POWER_W / 2;
  localparam int unsigned RATIO_W = ROOT_W + FRACTION_W;
  localparam int unsigned LEFT_W = POWER_W + COUNT_W;
  localparam int unsigned RIGHT_W = 16 + SUM_W;
  localparam int unsigned COMPARE_W = RIGHT_W + 1;
  localparam int unsigned MULTIPLY_CYCLES = 3;
  localparam int unsigned SPREAD_W = 2 * ROOT_W + 3;
  localparam int unsigned LEVEL_W = 2 * POWER_W;

  // A hit kept for the next window of its channel, passed on once at most
  typedef struct packed {
    logic               passed;
    logic [FRAME_W-1:0] end_frame;
    logic [NCO_W-1:0]   nco_word;
    logic [PEAK_W-1:0]  peak;
    logic [PEAK_W-1:0]  floor_level;
    logic [EXP_W-1:0]   exponent;
    logic               aided;
  } kept_hit_t;

  // Lane fields of a kept hit, in a memory of their own to keep both in flops
  typedef struct packed {
    logic [LANES-1:0]                   lane_weighted;
    logic [LANES-1:0][LANE_SHIFT_W-1:0] lane_shift;
  } kept_lanes_t;

  typedef enum logic [2:0] {
    FS_IDLE,
    FS_FLOOR,
    FS_MEASURE,
    FS_FRACTION,
    FS_WAIT,
    FS_OUTPUT,
    FS_FULL,
    FS_AIDED
  } finish_state_e;

  finish_state_e               state;
  // The range sum and count are used on entry, to form the floor, and not held
  /* verilator lint_off UNUSEDSIGNAL */
  fft_summary_t                held;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [  SUM_W-1:0] floor_sum;
  logic          [COUNT_W-1:0] floor_count;
  logic          [        1:0] multiply_count;
  logic                        floor_ready;
  logic          [        2:0] roots_ready;
  logic                        measured;
  logic                        own_aided;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        full_passed;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // Own result of this window
  logic [ NCO_W-1:0] own_nco_word;
  logic [PEAK_W-1:0] own_floor_level;

  assign own_nco_word = 32'(bin_fraction <<< (4'd12 - held.log2_points));
  assign own_floor_level = (floor_count == '0) ? '0 :
                           (floor_quotient > SUM_W'(32'hFFFF_FFFF)) ?
                           32'hFFFF_FFFF : floor_quotient[PEAK_W-1:0];

  // Spread test over two multiplier stages: the smaller neighbour x (peak + 2 x larger) against
  // 1.5 x peak x larger. For a tone that fills the window the left side equals peak x larger,
  // so only the wider peak of a window that holds the carrier in part passes.
  logic [  ROOT_W-1:0] smaller;
  logic [  ROOT_W-1:0] spread_smaller;
  logic [  ROOT_W-1:0] spread_peak;
  logic [  ROOT_W-1:0] spread_larger;
  logic [  ROOT_W+1:0] spread_sum;
  logic [SPREAD_W-1:0] spread_left    [2];
  logic [SPREAD_W-1:0] spread_right   [2];
  logic                spread;

  assign smaller = toward_right ? root_left : root_right;

  // Register the operands, since the neighbour choice and the sum come first
  always_ff @(posedge clk) begin
    spread_smaller  <= smaller;
    spread_peak     <= root_peak;
    spread_larger   <= neighbour;
    spread_sum      <= (ROOT_W + 2)'(root_peak) + ((ROOT_W + 2)'(neighbour) << 1);
    spread_left[0]  <= SPREAD_W'(spread_smaller) * SPREAD_W'(spread_sum);
    spread_right[0] <= SPREAD_W'(spread_peak) * SPREAD_W'(spread_larger);
    spread_left[1]  <= spread_left[0];
    spread_right[1] <= spread_right[0];
  end

  assign spread = (spread_left[1] << 1) > (spread_right[1] << 1) + spread_right[1];

  // Kept hits, one per channel
  logic        [NUM_CHANNELS-1:0] kept_valid;
  kept_hit_t                      kept_read;
  kept_hit_t                      kept_write;
  logic                           kept_store;
  logic        [     FRAME_W-1:0] kept_distance;
  logic                           kept_here;
  logic                           restarted;
  logic                           keep_now;
  logic                           pass_now;
  logic                           own_stronger;
  logic                           lanes_differ;
  logic                           result_ready;

  // Port A only writes
  /* verilator lint_off UNUSEDSIGNAL */
  kept_hit_t                      unused_kept_a;
  kept_lanes_t                    unused_kept_lanes_a;
  /* verilator lint_on UNUSEDSIGNAL */
  kept_lanes_t                    kept_lanes_read;
  kept_lanes_t                    kept_lanes_write;

  assign kept_write.passed              = kept_here;
  assign kept_write.end_frame           = held.end_frame;
  assign kept_write.nco_word            = own_nco_word;
  assign kept_write.peak                = held.peak;
  assign kept_write.floor_level         = own_floor_level;
  assign kept_write.exponent            = held.exponent;
  assign kept_write.aided               = own_aided;
  assign kept_lanes_write.lane_weighted = held.lane_weighted;
  assign kept_lanes_write.lane_shift    = held.lane_shift;

  wr_ram_2p #(
      .WIDTH($bits(kept_hit_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_kept (
      .clk    (clk),
      .a_en   (kept_store),
      .a_we   (1'b1),
      .a_addr (held.channel),
      .a_wdata(kept_write),
      .a_wmask('1),
      .a_rdata(unused_kept_a),
      .b_en   (state == FS_FLOOR),
      .b_we   (1'b0),
      .b_addr (held.channel),
      .b_wdata('0),
      .b_wmask('0),
      .b_rdata(kept_read)
  );

  wr_ram_2p #(
      .WIDTH($bits(kept_lanes_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_kept_lanes (
      .clk    (clk),
      .a_en   (kept_store),
      .a_we   (1'b1),
      .a_addr (held.channel),
      .a_wdata(kept_lanes_write),
      .a_wmask('1),
      .a_rdata(unused_kept_lanes_a),
      .b_en   (state == FS_FLOOR),
      .b_we   (1'b0),
      .b_addr (held.channel),
      .b_wdata('0),
      .b_wmask('0),
      .b_rdata(kept_lanes_read)
  );

  // Take a kept hit only from the next window of the same search, or the one after a missed one
  assign kept_distance = held.end_frame - kept_read.end_frame;
  assign kept_here     = kept_valid[held.channel] && !restarted && (kept_distance != '0) &&
                         (kept_distance <= FRAME_W'(12'd1 << held.log2_points));
  assign keep_now = measured && spread && !restarted && !kept_here;
  assign pass_now = kept_here && measured && spread && own_stronger && !kept_read.passed;
  assign result_ready = (state == FS_WAIT) && (floor_ready || floor_done);
  assign kept_store = result_ready && (keep_now || pass_now);

  // Peaks of windows that weight other lanes are in other units, and the newer one counts as
  // the stronger, since a kept window holds the carrier only in part
  assign lanes_differ = (held.lane_weighted != kept_lanes_read.lane_weighted);

  // Compare the two peaks in tap units: P x 4^exponent
  function automatic logic stronger_or_equal(
      input logic [POWER_W-1:0] power, input logic [EXP_W-1:0] exponent,
      input logic [POWER_W-1:0] other_power, input logic [EXP_W-1:0] other_exponent);
    logic [EXP_W-1:0] step;
    if (exponent >= other_exponent) begin
      step = exponent - other_exponent;
      stronger_or_equal = (step >= EXP_W'(POWER_W / 2)) ? (power != '0) :
                          ((LEVEL_W'(power) << (2 * step)) >= LEVEL_W'(other_power));
    end else begin
      step = other_exponent - exponent;
      stronger_or_equal = (step >= EXP_W'(POWER_W / 2)) ? (other_power == '0) :
                          (LEVEL_W'(power) >= (LEVEL_W'(other_power) << (2 * step)));
    end
  endfunction

  always_ff @(posedge clk) begin
    own_stronger <= lanes_differ ||
                    stronger_or_equal(held.peak, held.exponent, kept_read.peak, kept_read.exponent);
  end

  // Track restarts of the channel in hand and the kept hits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_valid <= '0;
      restarted  <= 1'b0;
    end else begin
      if (state == FS_IDLE) begin
        restarted <= summary_valid && clear_valid && (clear_channel == summary.channel);
      end else if (clear_valid && (clear_channel == held.channel)) begin
        restarted <= 1'b1;
      end

      // A kept hit leaves with the channel's next result, whether it is taken or stale
      if (result_ready) begin
        kept_valid[held.channel] <= keep_now || pass_now;
      end
      if (clear_valid) begin
        kept_valid[clear_channel] <= 1'b0;
      end
    end
  end

  // Exchange the full test's peak and threshold with the aided ones
  function automatic fft_summary_t swapped(input fft_summary_t value);
    swapped                = value;
    swapped.peak           = value.aided_peak;
    swapped.left           = value.aided_left;
    swapped.right          = value.aided_right;
    swapped.peak_bin       = value.aided_peak_bin;
    swapped.threshold      = value.aid_threshold;
    swapped.aided_peak     = value.peak;
    swapped.aided_left     = value.left;
    swapped.aided_right    = value.right;
    swapped.aided_peak_bin = value.peak_bin;
    swapped.aid_threshold  = value.threshold;
  endfunction

  // Sequencing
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
      own_aided         <= 1'b0;
      full_passed       <= 1'b0;
      detections.valid  <= 1'b0;
      detections.result <= '0;
    end else begin
      if (floor_done) begin
        floor_ready <= 1'b1;
      end
      case (state)
        FS_IDLE: begin
          if (summary_valid) begin
            state <= summary.aid_active ? FS_FULL : FS_FLOOR;
            held <= summary;
            multiply_count <= '0;
            own_aided <= 1'b0;
            full_passed <= 1'b0;
            // Leave the peak and its in-range neighbours out of the floor
            floor_sum <= summary.range_sum - SUM_W'(summary.peak) -
                         (summary.left_in_range ? SUM_W'(summary.left) : '0) -
                         (summary.right_in_range ? SUM_W'(summary.right) : '0);
            floor_count <= summary.range_count - 1'b1 - COUNT_W'(summary.left_in_range) -
                           COUNT_W'(summary.right_in_range);
          end
        end

        // Test the full range first, and the aided bins only when it fails
        FS_FULL: begin
          multiply_count <= multiply_count + 1'b1;
          if (multiply_count == 2'(MULTIPLY_CYCLES - 1)) begin
            full_passed <= hit;
            if (hit || !held.aided_found) begin
              state <= FS_FLOOR;
            end else begin
              state          <= FS_AIDED;
              multiply_count <= '0;
              held <= swapped(held);
            end
          end
        end

        // Keep the aided peak if it passes, otherwise put the full test's peak back
        FS_AIDED: begin
          multiply_count <= multiply_count + 1'b1;
          if (multiply_count == 2'(MULTIPLY_CYCLES - 1)) begin
            state <= FS_FLOOR;
            if (hit) begin
              own_aided <= 1'b1;
            end else begin
              held <= swapped(held);
            end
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
          if (result_ready) begin
            state <= FS_OUTPUT;
            detections.valid <= 1'b1;
            detections.result.channel <= held.channel;
            detections.result.epoch <= held.epoch;
            detections.result.hit <= measured && !keep_now;
            detections.result.aided <= measured && !keep_now && own_aided;
            detections.result.nco_word <= own_nco_word;
            detections.result.peak <= held.peak;
            detections.result.floor_level <= own_floor_level;
            detections.result.exponent <= held.exponent;
            detections.result.lane_weighted <= held.lane_weighted;
            detections.result.lane_shift <= held.lane_shift;
            // Report a kept hit now with the stronger of the two peaks, or keep this window
            // instead when it is stronger but still spread
            if (kept_here) begin
              detections.result.hit <= !pass_now;
              detections.result.aided <= !pass_now && own_aided;
              if (!(measured && own_stronger)) begin
                detections.result.aided         <= kept_read.aided;
                detections.result.nco_word      <= kept_read.nco_word;
                detections.result.peak          <= kept_read.peak;
                detections.result.floor_level   <= kept_read.floor_level;
                detections.result.exponent      <= kept_read.exponent;
                detections.result.lane_weighted <= kept_lanes_read.lane_weighted;
                detections.result.lane_shift    <= kept_lanes_read.lane_shift;
              end
            end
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

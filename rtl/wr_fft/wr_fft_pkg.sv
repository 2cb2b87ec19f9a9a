// Search FFT internal types

package wr_fft_pkg;
  import wr_pkg::*;

  // Data path
  localparam int unsigned DATA_W = 16;
  localparam int unsigned TWIDDLE_W = 16;
  localparam int unsigned TWIDDLE_INDEX_W = 10;
  localparam int unsigned POINT_W = FFT_MAX_LOG2;
  localparam int unsigned BANK_DEPTH = 1024;
  localparam int unsigned BANK_ADDR_W = 10;
  localparam int unsigned SHIFT_W = 2;
  localparam int unsigned SCALE_W = 3;
  localparam int unsigned POWER_W = PEAK_W;
  localparam int unsigned SUM_W = POWER_W + FFT_MAX_LOG2;
  localparam int unsigned COUNT_W = FFT_MAX_LOG2 + 1;
  localparam int unsigned FRACTION_W = 16;

  // Combined search: reciprocal mantissa of a lane's floor and the bin weighting delay
  localparam int unsigned WEIGHT_W = 24;
  localparam int unsigned WEIGHT_SHIFT_W = 6;
  localparam int unsigned LEVEL_LOG2_W = 7;
  localparam int unsigned WEIGHT_LATENCY = 4;

  // Loaded samples are q x 2^LOAD_SHIFT, one more for the coarser half
  localparam int unsigned LOAD_SHIFT = 10;

  typedef struct packed {
    logic signed [DATA_W-1:0] im;
    logic signed [DATA_W-1:0] re;
  } complex_t;

  // Request fields kept per channel in the table
  typedef struct packed {
    logic [EPOCH_W-1:0]     epoch;
    logic [FFT_LOG2_W-1:0]  log2_points;
    logic [RING_ADDR_W-1:0] end_word;
    logic [SCALE_W-1:0]     scale_first;
    logic [SCALE_W-1:0]     scale_second;
    logic [STAMP_W-1:0]     end_stamp;
    logic [9:0]             search_range;
    logic [15:0]            threshold;
  } fft_payload_t;

  // Combining fields, kept in a memory of their own
  typedef struct packed {
    logic               combined;
    logic               lane1_present;
    logic [SCALE_W-1:0] lane1_scale_first;
    logic [SCALE_W-1:0] lane1_scale_second;
  } fft_combine_t;

  // Aided search fields, kept in a memory of their own
  typedef struct packed {
    logic                   aid_active;
    logic [NCO_W-1:0]       aid_frequency;
    logic [AID_RANGE_W-1:0] aid_range;
    logic [15:0]            aid_threshold;
  } fft_aid_t;

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [FRAME_W-1:0]   end_frame;
    fft_payload_t         payload;
    fft_combine_t         combine;
    fft_aid_t             aid;
  } fft_job_t;

  // Post-pass result, engine to finish
  typedef struct packed {
    logic [CHANNEL_W-1:0]               channel;
    logic [EPOCH_W-1:0]                 epoch;
    logic [FRAME_W-1:0]                 end_frame;
    logic [STAMP_W-1:0]                 end_stamp;
    logic [15:0]                        threshold;
    logic [FFT_LOG2_W-1:0]              log2_points;
    logic [EXP_W-1:0]                   exponent;
    logic [POINT_W-1:0]                 peak_bin;
    logic [POWER_W-1:0]                 peak;
    logic [POWER_W-1:0]                 left;
    logic [POWER_W-1:0]                 right;
    logic                               left_in_range;
    logic                               right_in_range;
    logic [SUM_W-1:0]                   range_sum;
    logic [COUNT_W-1:0]                 range_count;
    logic [LANES-1:0]                   lane_weighted;
    logic [LANES-1:0][LANE_SHIFT_W-1:0] lane_shift;
    logic                               aid_active;
    logic [15:0]                        aid_threshold;
    logic                               aided_found;
    logic [POINT_W-1:0]                 aided_peak_bin;
    logic [POWER_W-1:0]                 aided_peak;
    logic [POWER_W-1:0]                 aided_left;
    logic [POWER_W-1:0]                 aided_right;
  } fft_summary_t;

endpackage

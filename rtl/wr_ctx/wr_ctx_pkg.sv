// Channel control types

package wr_ctx_pkg;
  import wr_pkg::*;

  // Token counts: the longest quiet time is 2,156 symbols at 2^11 frames a symbol
  localparam int unsigned COUNT_W = 23;

  // Pipeline operations
  typedef enum logic [2:0] {
    OP_NONE   = 3'd0,
    OP_COMMIT = 3'd1,
    OP_TOKEN  = 3'd2,
    OP_DETECT = 3'd3,
    OP_VIT    = 3'd4,
    OP_FSYNC  = 3'd5,
    OP_TRK    = 3'd6,
    OP_TSRCH  = 3'd7
  } op_kind_e;

  // Control word of one channel
  typedef struct packed {
    chan_state_e         state;
    logic [EPOCH_W-1:0]  epoch;
    logic                changed;
    logic                pending;
    logic [EPOCH_W-1:0]  pending_epoch;
    logic                pending_abort;
    logic                adopt_wait;
    logic [SEQ_W-1:0]    sequence_number;
    logic                burst_open;
    logic                hit_held;
    logic                header_held;
    logic                header_applied;
    logic [FRAME_W-1:0]  due_frame;
    logic [LENGTH_W-1:0] length;
    logic                drain_hold;
    logic                decoded;
    logic                drain_late;
    logic [COUNT_W-1:0]  count;
    logic [COUNT_W-1:0]  quiet;
    logic [COUNT_W-1:0]  aid_quiet;
    logic [RATE_W-1:0]   rate;
    logic [LENGTH_W-1:0] length_limit;
    logic [1:0]          antenna;
    logic                aid_enable;
  } ctx_word_t;

  // Active settings before a channel's first adoption
  localparam chan_cfg_t ACTIVE_RESET = SETTINGS_RESET;

  // Control word after reset, holding the copies of the active settings it keeps
  localparam ctx_word_t WORD_RESET = '{
      state: ST_OFF,
      rate: ACTIVE_RESET.rate,
      length_limit: ACTIVE_RESET.length_limit,
      antenna: ACTIVE_RESET.antenna,
      aid_enable: ACTIVE_RESET.aid_enable,
      default: '0
  };

  // Burst information kept in the burst RAM
  typedef struct packed {
    logic [NODE_W-1:0]                  node;
    logic [NCO_W-1:0]                   coarse_word;
    logic [PEAK_W-1:0]                  peak;
    logic [PEAK_W-1:0]                  floor_level;
    logic [EXP_W-1:0]                   exponent;
    logic [3:0]                         timing_offset;
    logic [STAMP_W-1:0]                 sync_stamp;
    logic                               inverted;
    logic [NCO_W-1:0]                   loop_word;
    logic [ESN0_W-1:0]                  esn0;
    logic [SHARE_W-1:0]                 b_share;
    logic [LANES-1:0]                   lane_weighted;
    logic [LANES-1:0][LANE_SHIFT_W-1:0] lane_shift;
    logic                               aided;
  } burst_t;

  // Aborted record waiting for the record port
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [SEQ_W-1:0]   sequence_number;
    logic               in_progress;
    logic [1:0]         antenna;
  } held_record_t;

  // Frame numbers wrap, so a due frame is reached when it lies at most half the range behind
  function automatic logic frame_reached(input logic [FRAME_W-1:0] now,
                                         input logic [FRAME_W-1:0] due);
    logic [FRAME_W-1:0] behind;
    behind = now - due;
    frame_reached = !behind[FRAME_W-1];
  endfunction

  // Frames per symbol as a shift: 64 x 2^(5 - r)
  function automatic logic [3:0] symbol_shift(input logic [RATE_W-1:0] rate);
    symbol_shift = (rate > 3'd5) ? 4'd6 : 4'd11 - {1'b0, rate};
  endfunction

  // Coded symbols of a frame with L payload bytes: 2 x (16 + 8L + 32 + 6)
  function automatic logic [CODED_LEN_W-1:0] coded_length(input logic [LENGTH_W-1:0] length);
    coded_length = CODED_LEN_W'(2 * (HEADER_BITS + CRC_BITS + TAIL_BITS)) + {length, 4'd0};
  endfunction

  // Tokens of the longest burst after an early end
  function automatic logic [COUNT_W-1:0] quiet_tokens(input logic [RATE_W-1:0] rate);
    quiet_tokens = COUNT_W'(MAX_CODED_SYMBOLS) << symbol_shift(rate);
  endfunction

  // Frames of the aided quiet time: the longest burst that LENGTH_LIMIT allows, 236 + 16 L symbols
  localparam int unsigned AID_QUIET_BASE_SYMBOLS = 236;

  function automatic logic [COUNT_W-1:0] aid_quiet_frames(input logic [RATE_W-1:0] rate,
                                                          input logic [LENGTH_W-1:0] length_limit);
    logic [LENGTH_W:0] bytes;
    bytes = (length_limit > LENGTH_W'(MAX_PAYLOAD_BYTES)) ? (LENGTH_W + 1)'(MAX_PAYLOAD_BYTES) :
        {1'b0, length_limit};
    aid_quiet_frames = (COUNT_W'(AID_QUIET_BASE_SYMBOLS) + (COUNT_W'(bytes) << 4)) <<
        symbol_shift(rate);
  endfunction

  // Header length within the air format
  function automatic logic length_valid(input logic [LENGTH_W-1:0] length);
    length_valid = (length >= LENGTH_W'(MIN_PAYLOAD_BYTES)) &&
        (length <= LENGTH_W'(MAX_PAYLOAD_BYTES));
  endfunction

endpackage

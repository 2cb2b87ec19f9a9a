// Wallowa-RX shared definitions

package wr_pkg;

  // Block size
  localparam int unsigned NUM_CHANNELS = 32;
  localparam int unsigned NUM_RINGS = 4;
  localparam int unsigned CHANNEL_W = 5;
  localparam int unsigned RING_W = 2;
  localparam int unsigned CHANNELS_PER_RING = NUM_CHANNELS / NUM_RINGS;

  // Clock and frame budget
  localparam int unsigned CYCLES_PER_SAMPLE = 78;
  localparam int unsigned SAMPLES_PER_FRAME = 16;
  localparam int unsigned CYCLES_PER_FRAME = 1250;
  localparam int unsigned SLOT_CYCLES = 34;

  // Word widths
  localparam int unsigned AXIS_W = 32;
  localparam int unsigned ADC_W = 12;
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned CHAN_SAMPLE_W = 18;
  localparam int unsigned TAP_W = 16;
  localparam int unsigned QUANT_W = 4;
  localparam int unsigned SOFT_W = 4;
  localparam int unsigned EPOCH_W = 16;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned FRAME_W = 16;
  localparam int unsigned STAMP_W = 64;
  localparam int unsigned STAMP_FRAC_W = 32;
  localparam int unsigned GAIN_W = 7;
  localparam logic [GAIN_W-1:0] GAIN_RESET = 7'd48;
  localparam int unsigned NCO_W = 32;
  localparam int unsigned RATE_W = 3;
  localparam int unsigned PEAK_W = 32;
  localparam int unsigned EXP_W = 5;
  localparam int unsigned ESN0_W = 16;
  localparam int unsigned BIN_W = 12;
  localparam int unsigned NODE_W = 8;
  localparam int unsigned LENGTH_W = 8;
  localparam int unsigned CODED_LEN_W = 12;
  localparam int unsigned STEP_W = 11;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned RING_INDEX_W = 16;
  localparam int unsigned RING_SIZE_W = 5;
  localparam int unsigned PAYLOAD_BUFFERS = 2;
  localparam int unsigned BUF_ID_W = 1;

  // Search ring and windows
  localparam int unsigned RING_SAMPLES = 3072;
  localparam int unsigned RING_WORDS = RING_SAMPLES / 4;
  localparam int unsigned RING_ADDR_W = 10;
  localparam int unsigned FFT_MAX_LOG2 = 11;
  localparam int unsigned FFT_LOG2_W = 4;
  localparam int unsigned RING_READ_LATENCY = 2;

  // Antenna B pairing, in input samples and cycles
  localparam int unsigned B_SKEW_SAMPLES = 64;
  localparam int unsigned B_LEAD_SAMPLES = 32;
  localparam int unsigned B_WAIT_CYCLES = 700;
  localparam int unsigned CHAN_FRAME_DELAY = 1600;
  localparam int unsigned LANES = 2;
  localparam int unsigned SHARE_W = 8;
  localparam int unsigned LANE_SHIFT_W = 5;

  // Frequency memory
  localparam int unsigned NODE_ENTRIES = 256;
  localparam int unsigned NODE_TIME_W = 24;
  localparam int unsigned NODE_TIME_LSB = 30;
  localparam int unsigned MAX_AGE_W = 23;
  localparam int unsigned AID_RANGE_W = 6;

  // Fixed application counts, in the channel's own frames
  localparam int unsigned HIT_APPLY_FRAMES = 512;
  localparam int unsigned HEADER_APPLY_FRAMES = 32;
  localparam int unsigned DRAIN_FRAMES = 256;
  localparam int unsigned SOFT_READ_LATENCY = 2;

  // Air format, in symbols
  localparam int unsigned CARRIER_SYMBOLS = 64;
  localparam int unsigned ALTERNATING_SYMBOLS = 32;
  localparam int unsigned SYNC_SYMBOLS = 32;
  localparam int unsigned HEADER_BITS = 16;
  localparam int unsigned CRC_BITS = 32;
  localparam int unsigned TAIL_BITS = 6;
  localparam int unsigned MIN_PAYLOAD_BYTES = 8;
  localparam int unsigned MAX_PAYLOAD_BYTES = 128;
  localparam int unsigned HEADER_CODED_SYMBOLS = 128;
  localparam int unsigned HEADER_STEPS = 64;
  localparam int unsigned MAX_CODED_SYMBOLS =
      2 * (HEADER_BITS + 8 * MAX_PAYLOAD_BYTES + CRC_BITS + TAIL_BITS);
  localparam int unsigned SOFT_BUFFER_SYMBOLS = 2304;
  localparam int unsigned TAP_SAMPLES_PER_SYMBOL = 16;
  localparam int unsigned NO_TIMING_SYMBOLS = 96;
  localparam int unsigned NO_SYNC_SYMBOLS = 128;

  // Record slot layout, in bytes
  localparam int unsigned SLOT_BYTES = 256;
  localparam int unsigned RECORD_HEADER_BYTES = 32;
  localparam int unsigned PAYLOAD_OFFSET = 32;

  // Symbol rates: r = 0 is 31.25 symbols/s, r = 5 is 1,000 symbols/s
  localparam int unsigned NUM_RATES = 6;
  typedef logic [RATE_W-1:0] rate_t;

  // Window length log2 per rate
  function automatic logic [FFT_LOG2_W-1:0] window_log2(input rate_t rate);
    case (rate)
      3'd0: window_log2 = 4'd11;
      3'd1: window_log2 = 4'd11;
      3'd2: window_log2 = 4'd10;
      3'd3: window_log2 = 4'd9;
      3'd4: window_log2 = 4'd8;
      default: window_log2 = 4'd7;
    endcase
  endfunction

  // Tracking tap stage (1..7) per rate
  function automatic logic [2:0] track_stage(input rate_t rate);
    track_stage = 3'd7 - ((rate > 3'd5) ? 3'd5 : rate);
  endfunction

  // Group delay from the input to the tracking tap, in ns, per rate
  function automatic logic [31:0] chain_delay_ns(input rate_t rate);
    case (rate)
      3'd0: chain_delay_ns = 32'd7765137;
      3'd1: chain_delay_ns = 32'd4765137;
      3'd2: chain_delay_ns = 32'd3265137;
      3'd3: chain_delay_ns = 32'd2515137;
      3'd4: chain_delay_ns = 32'd640137;
      default: chain_delay_ns = 32'd327637;
    endcase
  endfunction

  // Channel states
  typedef enum logic [2:0] {
    ST_OFF    = 3'd0,
    ST_SEARCH = 3'd1,
    ST_TIMING = 3'd2,
    ST_TRACK  = 3'd3,
    ST_FRAME  = 3'd4,
    ST_DRAIN  = 3'd5
  } chan_state_e;

  // Events into wr_ctx
  typedef enum logic [3:0] {
    EV_NONE           = 4'd0,
    EV_TIMING_DONE    = 4'd1,
    EV_NO_TIMING      = 4'd2,
    EV_LOSS_OF_LOCK   = 4'd3,
    EV_SYNC           = 4'd4,
    EV_NO_SYNC        = 4'd5,
    EV_BUSY           = 4'd6,
    EV_FRAME_COMPLETE = 4'd7,
    EV_HEADER         = 4'd8,
    EV_DECODE_DONE    = 4'd9
  } event_code_e;

  // Record status codes
  typedef enum logic [3:0] {
    RS_DECODED   = 4'd0,
    RS_CRC_ERROR = 4'd1,
    RS_HEADER    = 4'd2,
    RS_NO_TIMING = 4'd3,
    RS_NO_SYNC   = 4'd4,
    RS_LOST_LOCK = 4'd5,
    RS_BUSY      = 4'd6,
    RS_ABORTED   = 4'd7
  } record_status_e;

  // Antenna setting of a channel; code 3 is reserved and acts as A
  localparam logic [1:0] ANTENNA_A = 2'd0;
  localparam logic [1:0] ANTENNA_B = 2'd1;
  localparam logic [1:0] ANTENNA_COMBINED = 2'd2;

  // Per-channel settings, shadow and active
  typedef struct packed {
    logic                  enable;
    rate_t                 rate;
    logic [1:0]            timing_block;
    logic [2:0]            tolerance;
    logic [LENGTH_W-1:0]   length_limit;
    logic [9:0]            search_range;
    logic [15:0]           threshold;
    logic [31:0]           sync_word;
    logic [3:0]            loop_kp;
    logic [3:0]            loop_ki;
    logic [3:0]            timing_gain;
    logic [3:0]            lock_windows;
    logic [1:0]            antenna;
    logic [2:0]            combine_span;
    logic                  aid_enable;
    logic [AID_RANGE_W-1:0] aid_range;
    logic [15:0]           aid_threshold;
    logic [NCO_W-1:0]      aid_frequency;
  } chan_cfg_t;

  // Shadow settings after reset, which are also a channel's active settings before its first adoption
  localparam chan_cfg_t SETTINGS_RESET = '{
      enable: 1'b0,
      rate: 3'd5,
      timing_block: 2'd1,
      tolerance: 3'd2,
      length_limit: 8'd128,
      search_range: 10'h300,
      threshold: 16'h1800,
      sync_word: 32'h1ACFFC1D,
      loop_kp: 4'h5,
      loop_ki: 4'h9,
      timing_gain: 4'h4,
      lock_windows: 4'h4,
      antenna: ANTENNA_A,
      combine_span: 3'd0,
      aid_enable: 1'b0,
      aid_range: 6'd16,
      aid_threshold: 16'h0E00,
      aid_frequency: '0
  };

  // Register words of a channel's settings, indexed by register: CFG, SEARCH, SYNC, LOOP, AID, AID_FREQ
  localparam int unsigned SETTINGS_WORDS = 6;

  function automatic logic [SETTINGS_WORDS-1:0][31:0] settings_words(input chan_cfg_t cfg);
    settings_words[0] = {
      6'd0, cfg.antenna, cfg.length_limit, 5'd0, cfg.tolerance, 2'd0, cfg.timing_block, cfg.rate, cfg.enable
    };
    settings_words[1] = {cfg.threshold, 6'd0, cfg.search_range};
    settings_words[2] = cfg.sync_word;
    settings_words[3] = {13'd0, cfg.combine_span, cfg.lock_windows, cfg.timing_gain, cfg.loop_ki, cfg.loop_kp};
    settings_words[4] = {cfg.aid_threshold, 2'd0, cfg.aid_range, 7'd0, cfg.aid_enable};
    settings_words[5] = cfg.aid_frequency;
  endfunction

  // Slot token, wr_ctx to wr_ddc and on to the lane
  typedef struct packed {
    logic [CHANNEL_W-1:0]   channel;
    logic [EPOCH_W-1:0]     epoch;
    chan_state_e            state;
    logic                   first;
    logic [FRAME_W-1:0]     frame;
    logic                   bank;
    chan_cfg_t              cfg;
    logic [NCO_W-1:0]       nco_word;
    logic [3:0]             timing_offset;
    logic [CODED_LEN_W-1:0] coded_length;
    logic [LANES-1:0]       lane_weighted;
    logic [LANES-1:0][LANE_SHIFT_W-1:0] lane_shift;
    logic                   aid_active;
  } token_t;

  // Detection result, wr_fft to wr_ctx
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [EPOCH_W-1:0]   epoch;
    logic                 hit;
    logic [NCO_W-1:0]     nco_word;
    logic [PEAK_W-1:0]    peak;
    logic [PEAK_W-1:0]    floor_level;
    logic [EXP_W-1:0]     exponent;
    logic [FRAME_W-1:0]   window_frame;
    logic [STAMP_W-1:0]   window_stamp;
    logic [LANES-1:0]     lane_weighted;
    logic [LANES-1:0][LANE_SHIFT_W-1:0] lane_shift;
    logic                 aided;
  } detection_t;

  // Lane and decoder events
  typedef struct packed {
    event_code_e          code;
    logic [CHANNEL_W-1:0] channel;
    logic [EPOCH_W-1:0]   epoch;
    logic [FRAME_W-1:0]   frame;
    logic [63:0]          data;
    logic [31:0]          aux;
  } event_t;

  // Window request, wr_acqbuf to wr_fft
  typedef struct packed {
    logic [CHANNEL_W-1:0]   channel;
    logic [EPOCH_W-1:0]     epoch;
    logic [FFT_LOG2_W-1:0]  log2_points;
    logic [RING_ADDR_W-1:0] end_word;
    logic [2:0]             scale_first;
    logic [2:0]             scale_second;
    logic [FRAME_W-1:0]     end_frame;
    logic [STAMP_W-1:0]     end_stamp;
    logic [9:0]             search_range;
    logic [15:0]            threshold;
    logic                   combined;
    logic                   lane1_present;
    logic [2:0]             lane1_scale_first;
    logic [2:0]             lane1_scale_second;
    logic                   aid_active;
    logic [NCO_W-1:0]       aid_frequency;
    logic [AID_RANGE_W-1:0] aid_range;
    logic [15:0]            aid_threshold;
  } window_req_t;

  // Soft symbol, wr_trk to wr_fsync
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [EPOCH_W-1:0]   epoch;
    logic [SOFT_W-1:0]    soft_value;
    logic [FRAME_W-1:0]   frame;
    logic [STAMP_W-1:0]   stamp;
    logic [NCO_W-1:0]     loop_word;
    logic [ESN0_W-1:0]    esn0;
    logic                 locked;
    logic [SHARE_W-1:0]   b_share;
  } symbol_t;

  // Decoder job, wr_fsync to wr_vit
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [EPOCH_W-1:0]   epoch;
    logic                 is_frame;
    logic [STEP_W-1:0]    steps;
    logic [FRAME_W-1:0]   frame;
  } vit_job_t;

  // Record header, as written to the slot
  typedef struct packed {
    logic [PEAK_W-1:0]    floor_level;
    logic [PEAK_W-1:0]    peak;
    logic [EXP_W-1:0]     exponent;
    logic [2:0]           flags;
    logic [SHARE_W-1:0]   b_share;
    logic [ESN0_W-1:0]    esn0;
    logic [NCO_W-1:0]     frequency;
    logic [STAMP_W-1:0]   stamp;
    logic [LENGTH_W-1:0]  length;
    logic [NODE_W-1:0]    node;
    logic [SEQ_W-1:0]     sequence_number;
    logic [EPOCH_W-1:0]   epoch;
    logic                 reserved_low;
    logic [1:0]           antenna;
    logic [CHANNEL_W-1:0] channel;
    record_status_e       status;
    logic [1:0]           reserved_valid;
    logic                 aided;
    logic                 valid;
  } record_header_t;

  // Record flag bits
  localparam int unsigned FLAG_INVERTED = 0;
  localparam int unsigned FLAG_IN_PROGRESS = 1;
  localparam int unsigned FLAG_HAS_PAYLOAD = 2;

  // Record request, wr_ctx to wr_dma
  typedef struct packed {
    record_header_t       header;
    logic                 has_payload;
    logic                 discard;
    logic [BUF_ID_W-1:0]  buffer;
  } record_req_t;

  // Global settings, wr_regs to the units
  typedef struct packed {
    logic [15:0] gain_target;
    logic        agc_freeze;
    logic [3:0]  power_log2;
    logic [3:0]  dc_shift;
    logic        b_enable;
    logic [7:0]  b_loss_frames;
  } global_cfg_t;

  // Ring settings, wr_regs to wr_dma
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]   base;
    logic [RING_SIZE_W-1:0]  size_log2;
    logic [RING_INDEX_W-1:0] consumer;
    logic [15:0]             coalesce_count;
    logic [31:0]             coalesce_timeout;
  } ring_cfg_t;

  // Ring state, wr_dma to wr_regs
  typedef struct packed {
    logic [RING_INDEX_W-1:0] producer;
    logic [RING_INDEX_W-1:0] last_producer;
    logic [31:0]             drops;
    logic                    halted;
    logic [1:0]              error_response;
    logic [AXI_ADDR_W-1:0]   error_address;
    logic                    irq_records;
    logic                    applied;
    logic                    switched;
  } ring_status_t;

  // Node memory entry and block update
  typedef struct packed {
    logic                   valid;
    logic [NCO_W-1:0]       frequency;
    logic [NODE_TIME_W-1:0] stamp_time;
  } node_entry_t;

  typedef struct packed {
    logic [NODE_W-1:0]      node;
    logic [NCO_W-1:0]       frequency;
    logic [NODE_TIME_W-1:0] stamp_time;
  } node_update_t;

  typedef enum logic {
    NODE_READ  = 1'b0,
    NODE_WRITE = 1'b1
  } node_access_e;

endpackage

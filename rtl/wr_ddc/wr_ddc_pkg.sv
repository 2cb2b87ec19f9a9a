// DDC widths and context layout

package wr_ddc_pkg;
  import wr_pkg::CHANNEL_W;
  import wr_pkg::NCO_W;

  // Datapath widths
  localparam int unsigned STAGE_W = 16;
  localparam int unsigned SINE_W = 16;
  localparam int unsigned PHASE_TOP_W = 10;
  localparam int unsigned PRESUM_W = STAGE_W + 1;
  localparam int unsigned ACC_W = 36;
  localparam int unsigned PARTIAL_W = 24;
  localparam int unsigned PARTIAL_SHIFT = 9;

  // Input count and per-stage sample index
  localparam int unsigned COUNT_W = 9;
  localparam int unsigned INDEX_W = COUNT_W - 1;

  // Slots since antenna B was last absent, saturating
  localparam int unsigned PRESENT_W = 10;

  // Context memories
  localparam int unsigned WORD_ADDR_W = 6;
  localparam int unsigned SAMPLE_ADDR_W = CHANNEL_W + WORD_ADDR_W;
  localparam int unsigned PARTIAL_ADDR_W = CHANNEL_W + 3;
  localparam int unsigned CONTROL_W = NCO_W + PRESENT_W + COUNT_W + 1;

  // Slot timing, in cycles after the token is taken. The context and the channel sample are read
  // in cycle 0, the partial sum starts its reads in cycle 2 and writes its result in cycle
  // 2K + PARTIAL_END, and stage s of the chain issues its multiply in cycle CHAIN_START + 3(s - 1).
  localparam int unsigned CYCLE_W = 6;
  localparam int unsigned CONTEXT_CYCLE = 1;
  localparam int unsigned WRITE_BACK_CYCLE = 2;
  localparam int unsigned PARTIAL_START = 1;
  localparam int unsigned PARTIAL_END = PARTIAL_START + 8;
  localparam int unsigned CHAIN_START = 6;

  typedef logic [2:0] stage_t;

  typedef struct packed {
    logic signed [STAGE_W-1:0] i;
    logic signed [STAGE_W-1:0] q;
  } sample_t;

  typedef struct packed {
    logic signed [PARTIAL_W-1:0] i;
    logic signed [PARTIAL_W-1:0] q;
  } partial_t;

  typedef struct packed {
    logic [NCO_W-1:0]     phase;
    logic [PRESENT_W-1:0] present;
    logic [COUNT_W-1:0]   count;
    logic                 primed;
  } control_t;

  // Slots before the newest one whose inputs reach a tap: (N - 1) x 2^(s - 1) summed over its stages
  localparam logic [PRESENT_W-1:0] SEARCH_MEMORY = 10'd298;

  function automatic logic [PRESENT_W-1:0] track_memory(input wr_pkg::rate_t rate);
    case (rate)
      3'd0: track_memory = 10'd970;
      3'd1: track_memory = 10'd586;
      3'd2: track_memory = 10'd394;
      3'd3: track_memory = 10'd298;
      3'd4: track_memory = 10'd58;
      default: track_memory = 10'd18;
    endcase
  endfunction

  // Delay-line layout within a channel's 64 words. Every buffer is a power of two aligned to its
  // size, so a sample index masked to the buffer size is ORed onto the base.
  function automatic logic [WORD_ADDR_W-1:0] even_base(input stage_t stage);
    case (stage)
      3'd1: even_base = 6'd32;
      3'd2: even_base = 6'd36;
      3'd3: even_base = 6'd16;
      3'd4: even_base = 6'd0;
      3'd5: even_base = 6'd40;
      3'd6: even_base = 6'd44;
      default: even_base = 6'd48;
    endcase
  endfunction

  function automatic logic [WORD_ADDR_W-1:0] even_mask(input stage_t stage);
    case (stage)
      3'd3: even_mask = 6'd7;
      3'd4: even_mask = 6'd15;
      default: even_mask = 6'd3;
    endcase
  endfunction

  function automatic logic [WORD_ADDR_W-1:0] odd_base(input stage_t stage);
    case (stage)
      3'd1: odd_base = 6'd54;
      3'd2: odd_base = 6'd55;
      3'd3: odd_base = 6'd52;
      3'd4: odd_base = 6'd24;
      3'd5: odd_base = 6'd56;
      3'd6: odd_base = 6'd57;
      default: odd_base = 6'd58;
    endcase
  endfunction

  function automatic logic [WORD_ADDR_W-1:0] odd_mask(input stage_t stage);
    case (stage)
      3'd3: odd_mask = 6'd1;
      3'd4: odd_mask = 6'd7;
      default: odd_mask = 6'd0;
    endcase
  endfunction

  // Word address of a sample in an even or odd delay line
  // verilator lint_off UNUSEDSIGNAL
  // No buffer holds more than 16 samples, so the top index bits never reach the address.
  function automatic logic [WORD_ADDR_W-1:0] line_address(input stage_t stage, input logic odd,
                                                          input logic [INDEX_W-1:0] index);
    logic [WORD_ADDR_W-1:0] low;
    low = index[WORD_ADDR_W-1:0];
    if (odd) begin
      line_address = odd_base(stage) | (low & odd_mask(stage));
    end else begin
      line_address = even_base(stage) | (low & even_mask(stage));
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Clamp a wide value to the stage sample range
  function automatic logic signed [STAGE_W-1:0] clamp_sample(input logic signed [ACC_W-1:0] value);
    if (value > ACC_W'(2 ** (STAGE_W - 1) - 1)) begin
      clamp_sample = STAGE_W'(2 ** (STAGE_W - 1) - 1);
    end else if (value < -ACC_W'(2 ** (STAGE_W - 1))) begin
      clamp_sample = STAGE_W'(-(2 ** (STAGE_W - 1)));
    end else begin
      clamp_sample = value[STAGE_W-1:0];
    end
  endfunction

endpackage

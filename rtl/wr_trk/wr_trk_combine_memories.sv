// Combiner estimates and word memories

module wr_trk_combine_memories
  import wr_pkg::*;
  import wr_trk_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 load_start,
    input  logic [CHANNEL_W-1:0] load_channel,
    input  logic                 loading,
    input  logic                 store_start,
    input  logic [CHANNEL_W-1:0] channel,
    input  estimates_t           held,
    output estimates_t           incoming,
    output logic                 load_done,
    input  logic                 read_enable,
    input  logic [CHANNEL_W-1:0] read_channel,
    output weights_t             read_word,
    output logic [   GAIN_W-1:0] read_gain   [2],
    input  logic                 write_enable,
    input  weights_t             write_word,
    input  logic [   GAIN_W-1:0] write_gain  [2]
);

  localparam int unsigned STATE_WORD_W = 32;
  localparam int unsigned PAIR_W = 2 * STATE_WORD_W;
  localparam int unsigned PAIRS = (ESTIMATES_W + PAIR_W - 1) / PAIR_W;
  localparam int unsigned PAIR_INDEX_W = $clog2(PAIRS);
  localparam int unsigned SLOT_W = $clog2(2 * PAIRS);
  localparam int unsigned STATE_ADDR_W = CHANNEL_W + SLOT_W;
  localparam logic [AMP_W-1:0] RESTART_AMP = AMP_W'(1 << UNIT_LOG2);

  // Weights as stored, without the restart amplitude, which is always 2^15
  typedef struct packed {
    logic signed [WEIGHT_W-1:0] weight0_i;
    logic signed [WEIGHT_W-1:0] weight0_q;
    logic signed [WEIGHT_W-1:0] weight1_i;
    logic signed [WEIGHT_W-1:0] weight1_q;
    logic [OFFSET_W-1:0]        offset;
    logic                       combining;
    logic                       rotate;
    logic [ANGLE_W-1:0]         delta;
    logic [SHARE_W-1:0]         b_share;
    logic [GAIN_W-1:0]          gain0;
    logic [GAIN_W-1:0]          gain1;
  } stored_word_t;

  localparam int unsigned WORD_W = WEIGHTS_W - AMP_W + 2 * GAIN_W;

  logic                          load_read;
  logic        [PAIR_INDEX_W-1:0] load_pair;
  logic        [PAIR_INDEX_W-1:0] read_pair;
  logic        [   CHANNEL_W-1:0] read_state_channel;
  logic                          storing;
  logic        [PAIR_INDEX_W-1:0] store_pair;
  logic        [STATE_ADDR_W-1:0] state_addr [2];
  logic        [STATE_WORD_W-1:0] state_wdata[2];
  logic        [STATE_WORD_W-1:0] state_rdata[2];
  logic        [PAIRS*PAIR_W-1:0] held_padded;
  logic        [      PAIR_W-1:0] held_pairs [2**PAIR_INDEX_W];
  stored_word_t                  word_stored;
  stored_word_t                  word_read;
  // verilator lint_off UNUSEDSIGNAL
  // The amplitude of the word to write is always 2^15, and the write port never reads.
  logic                          unused_amplitude;
  stored_word_t                  word_unused;
  // verilator lint_on UNUSEDSIGNAL

  // The estimates take six pairs of 32-bit words in one deeper memory
  assign held_padded = (PAIRS * PAIR_W)'(held);
  assign incoming = ESTIMATES_W'({held, state_rdata[0], state_rdata[1]});

  // Read the first pair as the entry leaves the queue, the rest while the load runs
  assign load_done = loading && (load_pair == PAIR_INDEX_W'(PAIRS - 1));
  assign load_read = load_start || (loading && !load_done);
  assign read_pair = load_start ? '0 : load_pair + 1'b1;
  assign read_state_channel = load_start ? load_channel : channel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_pair <= '0;
    end else if (load_start) begin
      load_pair <= '0;
    end else if (loading) begin
      load_pair <= load_pair + 1'b1;
    end
  end

  // Store from the first step of the weights on, when no estimate changes any more
  assign storing = store_start || (store_pair != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_pair <= '0;
    end else if (storing) begin
      store_pair <= (store_pair == PAIR_INDEX_W'(PAIRS - 1)) ? '0 : store_pair + 1'b1;
    end
  end

  for (genvar pair = 0; pair < 2 ** PAIR_INDEX_W; pair++) begin : g_pair
    if (pair < PAIRS) begin : g_held
      assign held_pairs[pair] = held_padded[(PAIRS-pair)*PAIR_W-1-:PAIR_W];
    end else begin : g_spare
      assign held_pairs[pair] = '0;
    end
  end

  for (genvar port = 0; port < 2; port++) begin : g_state_port
    assign state_addr[port] = storing ? {channel, store_pair, 1'(port)} :
        {read_state_channel, read_pair, 1'(port)};
    assign state_wdata[port] = held_pairs[store_pair][(2-port)*STATE_WORD_W-1-:STATE_WORD_W];
  end

  wr_ram_2p #(
      .WIDTH(STATE_WORD_W),
      .DEPTH(NUM_CHANNELS << SLOT_W)
  ) u_estimates_ram (
      .clk    (clk),
      .a_en   (load_read || storing),
      .a_we   (storing),
      .a_addr (state_addr[0]),
      .a_wdata(state_wdata[0]),
      .a_wmask('1),
      .a_rdata(state_rdata[0]),
      .b_en   (load_read || storing),
      .b_we   (storing),
      .b_addr (state_addr[1]),
      .b_wdata(state_wdata[1]),
      .b_wmask('1),
      .b_rdata(state_rdata[1])
  );

  // The word carries the gains that its weights are in
  assign unused_amplitude = ^write_word.amplitude;
  assign word_stored = '{
          weight0_i: write_word.weight0_i,
          weight0_q: write_word.weight0_q,
          weight1_i: write_word.weight1_i,
          weight1_q: write_word.weight1_q,
          offset: write_word.offset,
          combining: write_word.combining,
          rotate: write_word.rotate,
          delta: write_word.delta,
          b_share: write_word.b_share,
          gain0: write_gain[0],
          gain1: write_gain[1]
      };

  wr_ram_2p #(
      .WIDTH(WORD_W),
      .DEPTH(NUM_CHANNELS)
  ) u_weights_ram (
      .clk    (clk),
      .a_en   (read_enable),
      .a_we   (1'b0),
      .a_addr (read_channel),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata(word_read),
      .b_en   (write_enable),
      .b_we   (1'b1),
      .b_addr (channel),
      .b_wdata(word_stored),
      .b_wmask('1),
      .b_rdata(word_unused)
  );

  assign read_word = '{
          weight0_i: word_read.weight0_i,
          weight0_q: word_read.weight0_q,
          weight1_i: word_read.weight1_i,
          weight1_q: word_read.weight1_q,
          offset: word_read.offset,
          amplitude: RESTART_AMP,
          combining: word_read.combining,
          rotate: word_read.rotate,
          delta: word_read.delta,
          b_share: word_read.b_share
      };
  assign read_gain[0] = word_read.gain0;
  assign read_gain[1] = word_read.gain1;

endmodule

// Result stage of the channel control

module wr_ctx_result
  import wr_pkg::*;
  import wr_ctx_pkg::*;
#(
    parameter int unsigned BURST_W = $bits(burst_t),
    parameter int unsigned CFG_W   = $bits(chan_cfg_t)
) (
    input logic clk,
    input logic rst_n,

    // Operation in the write stage
    input logic      [CHANNEL_W-1:0] s2_channel,
    input logic      [  FRAME_W-1:0] s2_frame,
    input logic                      s2_bank,
    input chan_cfg_t                 shadow_cfg,

    // Token decided in the write stage
    input logic                       token_make,
    input chan_state_e                token_state,
    input logic        [ EPOCH_W-1:0] token_epoch,
    input logic                       token_first,
    input logic                       token_framed,
    input logic        [LENGTH_W-1:0] token_length,
    input logic                       token_aid_active,
    input logic                       token_cfg_from_ram,

    // Record decided in the write stage
    input logic        record_make,
    input record_req_t record_base,
    input logic        record_fill,
    input logic        record_loop,
    input logic        record_node,

    // Memory read data
    input logic [BURST_W-1:0] burst_rdata,
    input logic [  CFG_W-1:0] cfg_rdata,

    // Tokens and records
    output logic        token_push,
    output token_t      token_data,
    output logic        record_push,
    output record_req_t record_data
);

  logic        s3_token_valid;
  token_t      s3_token;
  logic        s3_cfg_from_ram;
  logic        s3_record_valid;
  record_req_t s3_record;
  logic        s3_record_fill;
  logic        s3_record_loop;
  logic        s3_record_node;
  burst_t      burst;

  // Carry tokens and records to the result stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_token_valid  <= 1'b0;
      s3_record_valid <= 1'b0;
    end else begin
      s3_token_valid  <= token_make;
      s3_record_valid <= record_make;
    end
  end

  always_ff @(posedge clk) begin
    if (token_make) begin
      s3_token.channel <= s2_channel;
      s3_token.epoch <= token_epoch;
      s3_token.state <= token_state;
      s3_token.first <= token_first;
      s3_token.frame <= s2_frame;
      s3_token.bank <= s2_bank;
      s3_token.cfg <= shadow_cfg;
      s3_token.nco_word <= '0;
      s3_token.timing_offset <= '0;
      s3_token.lane_weighted <= '0;
      s3_token.lane_shift <= '0;
      s3_token.coded_length <= token_framed ? coded_length(token_length) : '0;
      s3_token.aid_active <= token_aid_active;
      s3_cfg_from_ram <= token_cfg_from_ram;
    end
    if (record_make) begin
      s3_record <= record_base;
      s3_record_fill <= record_fill;
      s3_record_loop <= record_loop;
      s3_record_node <= record_node;
    end
  end

  // Fill tokens and records from the burst RAM
  assign burst = burst_t'(burst_rdata);

  always_comb begin
    token_push = s3_token_valid;
    token_data = s3_token;
    if (s3_cfg_from_ram) begin
      token_data.cfg = chan_cfg_t'(cfg_rdata);
    end
    if (s3_token.state != ST_SEARCH) begin
      token_data.nco_word = burst.coarse_word;
      token_data.lane_weighted = burst.lane_weighted;
      token_data.lane_shift = burst.lane_shift;
    end
    if ((s3_token.state == ST_TRACK) || (s3_token.state == ST_FRAME) ||
        (s3_token.state == ST_DRAIN)) begin
      token_data.timing_offset = burst.timing_offset;
    end

    record_push = s3_record_valid;
    record_data = s3_record;
    if (s3_record_fill) begin
      record_data.header.stamp = burst.sync_stamp;
      record_data.header.frequency = s3_record_loop ? burst.loop_word : burst.coarse_word;
      record_data.header.esn0 = s3_record_loop ? burst.esn0 : '0;
      record_data.header.b_share = s3_record_loop ? burst.b_share : '0;
      record_data.header.flags[FLAG_INVERTED] = burst.inverted;
      record_data.header.exponent = burst.exponent;
      record_data.header.peak = burst.peak;
      record_data.header.aided = burst.aided;
      record_data.header.floor_level = burst.floor_level;
      if (s3_record_node) begin
        record_data.header.node = burst.node;
      end
    end
  end

endmodule

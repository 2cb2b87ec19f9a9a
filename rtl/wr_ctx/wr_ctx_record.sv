// Record queue and held aborted records

module wr_ctx_record
  import wr_pkg::*;
  import wr_ctx_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS,
    parameter int unsigned QUEUE_DEPTH = 2,
    parameter int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Records of the write pipeline
    input  logic                            push,
    input  record_req_t                     push_data,
    output logic        [QUEUE_COUNT_W-1:0] queue_count,

    // Aborted records, one per channel
    input  logic                         held_set,
    input  logic         [CHANNEL_W-1:0] held_channel,
    input  held_record_t                 held_record,
    output logic         [ CHANNELS-1:0] held_valid,

    // Record port
    output logic        out_valid,
    input  logic        out_ready,
    output record_req_t out_record
);

  localparam int unsigned RECORD_W = $bits(record_req_t);
  localparam int unsigned INDEX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;

  logic                        queue_ready;
  logic                        queue_valid;
  logic                        queue_pop;
  logic         [RECORD_W-1:0] queue_data;
  held_record_t                held          [CHANNELS];
  logic         [CHANNELS-1:0] held_waiting;
  logic                        held_any;
  logic         [ INDEX_W-1:0] held_pick;
  logic                        load;
  record_req_t                 held_out;
  logic                        out_held;
  logic         [ INDEX_W-1:0] out_channel;
  logic                        handshake;
  logic                        unused_record;

  // Queue the records of the pipeline, whose first stage keeps a place free for each one in flight
  wr_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (queue_ready),
      .in_data  (push_data),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_data),
      .count    (queue_count)
  );

  assign unused_record = ^{queue_ready, held_channel};
  assign handshake = out_valid && out_ready;
  assign load = !out_valid || out_ready;
  assign queue_pop = load && queue_valid;

  // Pick the lowest held record that is not already on the port
  always_comb begin
    held_waiting = held_valid;
    if (out_valid && out_held) begin
      held_waiting[out_channel] = 1'b0;
    end
    held_any  = |held_waiting;
    held_pick = '0;
    for (int channel = CHANNELS - 1; channel >= 0; channel--) begin
      if (held_waiting[channel]) begin
        held_pick = INDEX_W'(channel);
      end
    end
  end

  // Keep each aborted record until the port has taken it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= '0;
    end else begin
      if (handshake && out_held) begin
        held_valid[out_channel] <= 1'b0;
      end
      if (held_set) begin
        held_valid[held_channel[INDEX_W-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (held_set) begin
      held[held_channel[INDEX_W-1:0]] <= held_record;
    end
  end

  // Present queued records ahead of held ones, so a channel's older records leave first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_held <= 1'b0;
      out_channel <= '0;
    end else if (load) begin
      out_valid <= queue_valid || held_any;
      out_held <= !queue_valid && held_any;
      out_channel <= held_pick;
    end
  end

  // Build the aborted record
  always_comb begin
    held_out = '0;
    held_out.header.valid = 1'b1;
    held_out.header.status = RS_ABORTED;
    held_out.header.channel = CHANNEL_W'(held_pick);
    held_out.header.epoch = held[held_pick].epoch;
    held_out.header.sequence_number = held[held_pick].sequence_number;
    held_out.header.flags[FLAG_IN_PROGRESS] = held[held_pick].in_progress;
    held_out.header.antenna = held[held_pick].antenna;
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_record <= queue_valid ? record_req_t'(queue_data) : held_out;
    end
  end

endmodule

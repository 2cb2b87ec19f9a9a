// Node memory updates of DECODED records

module wr_ctx_update
  import wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Record port, before and after the hold
    input  logic                    record_valid,
    input  logic                    record_ready,
    input  record_req_t             record,
    output logic                    port_valid,
    output logic                    port_ready,

    // Node memory
           wr_node_update_if.source updates
);

  logic         decoded;
  logic         hold;
  logic         take;
  logic         update_valid;
  node_update_t update;

  // Hold a DECODED record while the previous update waits, so updates leave in record order
  assign decoded = record.header.valid && !record.discard && (record.header.status == RS_DECODED);
  assign hold = record_valid && decoded && update_valid;
  assign port_valid = rst_n && record_valid && !hold;
  assign port_ready = record_ready && !hold;
  assign take = port_valid && record_ready && decoded;

  // Offer the update from the cycle after the record's handshake until it is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
    end else if (take) begin
      update_valid <= 1'b1;
    end else if (updates.ready) begin
      update_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      update.node <= record.header.node;
      update.frequency <= record.header.frequency;
      update.stamp_time <= record.header.stamp[NODE_TIME_LSB+:NODE_TIME_W];
    end
  end

  assign updates.valid  = update_valid;
  assign updates.update = update;

  // Fields that only the record port needs
  logic unused_update;
  assign unused_update = ^{record.has_payload, record.buffer};

endmodule

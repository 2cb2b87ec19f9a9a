// Handshakes, scheduling and status timing of wr_ctx

// The checker reads only some fields of the structures it watches
/* verilator lint_off UNUSEDSIGNAL */

module wr_ctx_checker
  import wr_pkg::*;
  import wr_ctx_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic              token_valid,
    input logic              token_ready,
    input token_t            token,
    input logic              record_valid,
    input logic              record_ready,
    input record_req_t       record,
    input logic              detection_valid,
    input logic              detection_ready,
    input logic        [3:0] event_valid,
    input logic        [3:0] event_ready,
    input logic              status_req,
    input logic              status_valid,
    input logic              update_valid,
    input logic              update_ready,
    input node_update_t      update,

    // Pipeline
    input op_kind_e                    select_kind,
    input logic                        s2_valid,
    input op_kind_e                    s2_kind,
    input logic        [CHANNEL_W-1:0] s2_channel,
    input logic                        token_push,
    input token_t                      token_data,
    input logic                        record_push,
    input record_req_t                 record_data,
    input logic        [ CHANNELS-1:0] held_valid,
    input logic                        pass_overrun
);

  localparam int unsigned INDEX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;

  // Properties read registers only: every signal of a cycle is captured at its closing edge and
  // checked one cycle later, so that no simulator sees a combinational net after the edge.
  // The reset check starts from power-up, so its enable starts from its declared value
  /* verilator lint_off PROCASSINIT */
  logic                   primed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic                   checked;
  logic                   reset_quiet;
  logic                   one_input;
  logic                   input_taken;
  op_kind_e               selected;
  logic                   token_pushed;
  logic                   token_in_order;
  logic                   token_on;
  logic                   record_in_order;
  logic                   status_rise;
  logic                   status_req_before;
  logic     [        2:0] status_wait;
  logic     [CHANNEL_W:0] last_token_channel;
  logic     [FRAME_W-1:0] last_token_frame;
  logic                   token_seen;
  logic                   record_aided_ok;
  logic                   record_aided;
  logic                   record_update;
  node_update_t           record_update_data;
  logic                   update_offered;
  logic                   update_taken;
  node_update_t           update_taken_data;
  logic     [        1:0] updates_waiting;
  node_update_t           update_waiting;
  logic                   update_decoded_ok;
  logic                   update_order_ok;
  logic                   update_single_ok;
  logic                   update_available;
  node_update_t           update_head;
  logic     [        1:0] updates_next;

  // Handshakes of the outputs
  wr_handshake_checker #(
      .WIDTH($bits(token_t))
  ) u_token_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(token_valid),
      .ready(token_ready),
      .data (token)
  );

  wr_handshake_checker #(
      .WIDTH($bits(record_req_t))
  ) u_record_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(record_valid),
      .ready(record_ready),
      .data (record)
  );

  wr_handshake_checker #(
      .WIDTH($bits(node_update_t))
  ) u_update_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(update_valid),
      .ready(update_ready),
      .data (update)
  );

  // Capture the cycle
  always_ff @(posedge clk) begin
    primed <= 1'b1;
    checked <= rst_n;
    reset_quiet <= rst_n || (!detection_ready && (event_ready == '0) && !token_valid &&
                             !record_valid);
    one_input <= $onehot0({detection_valid && detection_ready, event_valid & event_ready});
    input_taken <= rst_n && ((detection_valid && detection_ready) ||
                             ((event_valid & event_ready) != '0));
    selected <= rst_n ? select_kind : OP_NONE;
    token_pushed <= rst_n && token_push;
    token_in_order <= !token_push || !token_seen || (token_data.frame != last_token_frame) ||
        ({1'b0, token_data.channel} > last_token_channel);
    token_on <= !token_push || (token_data.state != ST_OFF);
    record_in_order <= !record_push || record_data.discard ||
        !held_valid[record_data.header.channel[INDEX_W-1:0]];
    status_req_before <= rst_n && status_req;
    status_rise <= rst_n && status_req && !status_req_before;
    record_aided_ok <= !record_valid || !record.header.aided ||
        ((record.header.status != RS_ABORTED) && !record.discard);
    record_aided <= rst_n && record_valid && record_ready && record.header.aided;
    record_update <= rst_n && record_valid && record_ready && record.header.valid &&
        !record.discard && (record.header.status == RS_DECODED);
    record_update_data.node <= record.header.node;
    record_update_data.frequency <= record.header.frequency;
    record_update_data.stamp_time <= record.header.stamp[NODE_TIME_LSB+:NODE_TIME_W];
    update_offered <= rst_n && update_valid;
    update_taken <= rst_n && update_valid && update_ready;
    update_taken_data <= update;
  end

  // Keep the DECODED records whose update has not been taken, the oldest first
  always_comb begin
    update_available = (updates_waiting != '0) || record_update;
    update_head = (updates_waiting != '0) ? update_waiting : record_update_data;
    updates_next = updates_waiting + 2'(record_update) - 2'(update_taken && update_available);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      updates_waiting <= '0;
      update_waiting <= '0;
      update_decoded_ok <= 1'b1;
      update_order_ok <= 1'b1;
      update_single_ok <= 1'b1;
    end else begin
      updates_waiting <= updates_next;
      if ((updates_waiting == '0) || update_taken) begin
        update_waiting <= record_update_data;
      end
      update_decoded_ok <= !update_offered || update_available;
      update_order_ok <= !update_taken || (update_available && (update_head == update_taken_data));
      update_single_ok <= (updates_next <= 2'd1);
    end
  end

  // Track the last token and the status request's age
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_seen <= 1'b0;
      last_token_channel <= '0;
      last_token_frame <= '0;
      status_wait <= '0;
    end else begin
      if (token_push) begin
        token_seen <= 1'b1;
        last_token_channel <= {1'b0, token_data.channel};
        last_token_frame <= token_data.frame;
      end
      if (status_valid || !status_req) begin
        status_wait <= '0;
      end else if (status_wait != '1) begin
        status_wait <= status_wait + 1'b1;
      end
    end
  end

  // Accept nothing in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) primed |-> reset_quiet)
  else $error("%m: port active in reset");

  // Take at most one input a cycle
  a_one_input :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> one_input)
  else $error("%m: more than one input taken in a cycle");

  // Apply an accepted input in the next cycle
  a_input_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && input_taken |-> s2_valid && (s2_kind >= OP_DETECT))
  else $error("%m: accepted input not applied in the next cycle");

  a_select_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && (selected != OP_NONE) |-> s2_valid && (s2_kind == selected))
  else $error("%m: selected operation lost");

  // Answer a status read within four cycles
  a_status_answer :
  assert property (@(posedge clk) disable iff (!rst_n) status_wait <= 3'd4)
  else $error("%m: status read not answered within four cycles");

  // Start each frame's tokens before the next frame
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !pass_overrun)
  else $error("%m: frame pass still running at the next frame");

  // Send tokens of one frame in ascending channel order, never for an OFF channel
  a_token_order :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> token_in_order)
  else $error("%m: tokens of a frame out of channel order");

  a_token_not_off :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> token_on)
  else $error("%m: token sent for an OFF channel");

  // Keep a channel's records in order behind its waiting aborted record
  a_record_behind_abort :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> record_in_order)
  else $error("%m: record queued ahead of the channel's aborted record");

  // Offer a node memory update only for a DECODED record, in record order, one at a time
  a_update_decoded :
  assert property (@(posedge clk) disable iff (!rst_n) update_decoded_ok)
  else $error("%m: node memory update without a DECODED record");

  a_update_order :
  assert property (@(posedge clk) disable iff (!rst_n) update_order_ok)
  else $error("%m: node memory update out of record order");

  a_update_single :
  assert property (@(posedge clk) disable iff (!rst_n) update_single_ok)
  else $error("%m: more than one DECODED record waiting for its update");

  // Never flag an aborted record or a discard as aided
  a_aided_clear :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> record_aided_ok)
  else $error("%m: ABORTED record or discard with the Aided bit set");

  c_aided_record :
  cover property (@(posedge clk) disable iff (!rst_n) record_aided);

  // Keep the write stage's channel in range for channel operations
  a_s2_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && ((s2_kind == OP_COMMIT) || (s2_kind == OP_TOKEN))
      |-> {1'b0, s2_channel} < (CHANNEL_W + 1)'(CHANNELS))
  else $error("%m: channel operation out of range");

endmodule

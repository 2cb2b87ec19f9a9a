// Channel status reads

module wr_ctx_status
  import wr_pkg::*;
  import wr_ctx_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS,
    parameter int unsigned ADDR_W   = (CHANNELS > 1) ? $clog2(CHANNELS) : 1,
    parameter int unsigned CFG_W    = $bits(chan_cfg_t)
) (
    input logic clk,
    input logic rst_n,

    // Host request and answer
    input  logic                        status_req,
    input  logic        [CHANNEL_W-1:0] status_channel,
    output logic                        status_valid,
    output chan_state_e                 status_state,
    output logic        [  EPOCH_W-1:0] status_epoch,
    output logic                        status_pending,
    output chan_cfg_t                   status_cfg,

    // Channel words
    input chan_state_e [CHANNELS-1:0]              states,
    input logic        [CHANNELS-1:0][EPOCH_W-1:0] epochs,
    input logic        [CHANNELS-1:0]              pending,
    input logic        [CHANNELS-1:0]              mailbox_valid,
    input logic        [CHANNELS-1:0]              cfg_valid,

    // Settings written in the write stage
    input logic                   cfg_write,
    input logic      [ADDR_W-1:0] cfg_address,
    input chan_cfg_t              shadow_cfg,

    // Settings RAM read port
    output logic             cfg_read,
    input  logic [CFG_W-1:0] cfg_rdata
);

  logic                      status_read;
  logic                      status_stage;
  logic      [CHANNEL_W-1:0] status_channel_q;
  logic                      status_forward;
  chan_cfg_t                 status_forward_cfg;
  logic                      status_channel_ok;
  logic      [   ADDR_W-1:0] status_index;

  // Answer a status read two cycles after the request
  assign status_read = rst_n && status_req && !status_stage && !status_valid;
  assign status_channel_ok = ({1'b0, status_channel_q} < (CHANNEL_W + 1)'(CHANNELS));
  assign cfg_read = status_read && !(cfg_write && (cfg_address == status_channel[ADDR_W-1:0]));
  assign status_index = status_channel_q[ADDR_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_stage <= 1'b0;
      status_valid <= 1'b0;
      status_channel_q <= '0;
      status_forward <= 1'b0;
    end else begin
      status_stage <= status_read;
      status_valid <= status_stage;
      if (status_read) begin
        status_channel_q <= status_channel;
        status_forward   <= !cfg_read;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (status_read) begin
      status_forward_cfg <= shadow_cfg;
    end
    if (status_stage) begin
      status_state <= status_channel_ok ? states[status_index] : ST_OFF;
      status_epoch <= status_channel_ok ? epochs[status_index] : '0;
      status_pending <= status_channel_ok && (pending[status_index] || mailbox_valid[status_index]);
      if (!status_channel_ok) begin
        status_cfg <= '0;
      end else if (!cfg_valid[status_index]) begin
        status_cfg <= ACTIVE_RESET;
      end else if (status_forward) begin
        status_cfg <= status_forward_cfg;
      end else begin
        status_cfg <= chan_cfg_t'(cfg_rdata);
      end
    end
  end

endmodule

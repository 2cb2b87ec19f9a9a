// Node memory testbench wrapper

module tb_node
  import wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Block updates
    input  logic                   update_valid,
    output logic                   update_ready,
    input  logic [     NODE_W-1:0] update_node,
    input  logic [      NCO_W-1:0] update_frequency,
    input  logic [NODE_TIME_W-1:0] update_time,

    // Settings
    input logic                   update_enable,
    input logic                   clear,
    input logic [  MAX_AGE_W-1:0] max_age,
    input logic [NODE_TIME_W-1:0] now_time,

    // Host access
    input  logic                   request,
    input  logic                   write,
    input  logic [     NODE_W-1:0] node,
    input  logic                   write_valid,
    input  logic [      NCO_W-1:0] write_frequency,
    input  logic [NODE_TIME_W-1:0] write_time,
    output logic                   done,
    output logic                   read_valid,
    output logic [      NCO_W-1:0] read_frequency,
    output logic [NODE_TIME_W-1:0] read_time,
    output logic                   read_fresh
);

  wr_node_update_if updates ();
  wr_node_host_if host ();

  // Flatten the interfaces
  assign updates.valid = update_valid;
  assign updates.update.node = update_node;
  assign updates.update.frequency = update_frequency;
  assign updates.update.stamp_time = update_time;
  assign update_ready = updates.ready;

  assign host.update_enable = update_enable;
  assign host.clear = clear;
  assign host.max_age = max_age;
  assign host.now_time = now_time;
  assign host.request = request;
  assign host.kind = write ? NODE_WRITE : NODE_READ;
  assign host.node = node;
  assign host.write_entry.valid = write_valid;
  assign host.write_entry.frequency = write_frequency;
  assign host.write_entry.stamp_time = write_time;
  assign done = host.done;
  assign read_valid = host.read_entry.valid;
  assign read_frequency = host.read_entry.frequency;
  assign read_time = host.read_entry.stamp_time;
  assign read_fresh = host.read_fresh;

  wr_node u_node (
      .clk    (clk),
      .rst_n  (rst_n),
      .updates(updates),
      .host   (host)
  );

endmodule

// Node frequency memory

module wr_node
  import wr_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          wr_node_update_if.sink updates,
          wr_node_host_if.memory host
);

  localparam int unsigned NODE_ADDR_W = $clog2(NODE_ENTRIES);
  localparam int unsigned WORD_W = NCO_W + NODE_TIME_W;

  typedef struct packed {
    logic [NCO_W-1:0]       frequency;
    logic [NODE_TIME_W-1:0] stamp_time;
  } node_word_t;

  logic [NODE_ENTRIES-1:0] entry_valid;
  logic                    host_waiting;
  logic                    update_wants;
  logic                    host_grant;
  logic                    update_grant;
  logic                    passed;
  logic                    granted;
  logic                    done;

  // Arbitrate between the block's update and the host
  assign host_waiting = rst_n && host.request && !granted && !done;
  assign update_wants = rst_n && updates.valid && host.update_enable;
  assign host_grant = host_waiting && (!update_wants || passed);
  assign update_grant = update_wants && !host_grant;
  assign updates.ready = rst_n && updates.valid && !(host.update_enable && host_grant);

  // Give the host the next cycle after it lost one to an update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed  <= 1'b0;
      granted <= 1'b0;
      done    <= 1'b0;
    end else begin
      passed  <= host_waiting && update_grant;
      granted <= host_grant;
      done    <= granted;
    end
  end

  assign host.done = done;

  // Access the RAM
  logic       [NODE_ADDR_W-1:0] ram_address;
  node_word_t                   ram_write_word;
  node_word_t                   ram_read_word;
  logic                         ram_enable;
  logic                         ram_write;

  assign ram_enable = update_grant || host_grant;
  assign ram_write  = update_grant || (host.kind == NODE_WRITE);

  always_comb begin
    if (update_grant) begin
      ram_address = updates.update.node;
      ram_write_word.frequency = updates.update.frequency;
      ram_write_word.stamp_time = updates.update.stamp_time;
    end else begin
      ram_address = host.node;
      ram_write_word.frequency = host.write_entry.frequency;
      ram_write_word.stamp_time = host.write_entry.stamp_time;
    end
  end

  wr_ram_1p #(
      .WIDTH(WORD_W),
      .DEPTH(NODE_ENTRIES)
  ) u_entries (
      .clk  (clk),
      .en   (ram_enable),
      .we   (ram_write),
      .addr (ram_address),
      .wdata(ram_write_word),
      .wmask('1),
      .rdata(ram_read_word)
  );

  // Keep the valid bits, which clear wins over a write
  always_ff @(posedge clk) begin
    if (!rst_n || host.clear) begin
      entry_valid <= '0;
    end else if (update_grant) begin
      entry_valid[updates.update.node] <= 1'b1;
    end else if (host_grant && (host.kind == NODE_WRITE)) begin
      entry_valid[host.node] <= host.write_entry.valid;
    end
  end

  // Register the word read and its valid bit, to keep the RAM's output off the age compare
  logic                         answer_valid;
  node_word_t                   answer_word;
  logic       [NODE_TIME_W-1:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_valid <= 1'b0;
    end else if (granted) begin
      answer_valid <= (host.kind == NODE_READ) && entry_valid[host.node];
    end
  end

  always_ff @(posedge clk) begin
    if (granted) begin
      answer_word <= ram_read_word;
    end
  end

  // Answer a read in the cycle of done
  assign age = host.now_time - answer_word.stamp_time;

  always_comb begin
    host.read_entry = '0;
    host.read_fresh = 1'b0;
    if (done && answer_valid) begin
      host.read_entry.valid = 1'b1;
      host.read_entry.frequency = answer_word.frequency;
      host.read_entry.stamp_time = answer_word.stamp_time;
      host.read_fresh = (host.max_age == '0) || (age <= NODE_TIME_W'(host.max_age));
    end
  end

endmodule

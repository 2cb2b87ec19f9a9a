// Node memory registers

module wr_regs_node
  import wr_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   access,
    input  logic                                   select,
    input  logic                                   pwrite,
    input  logic                [             7:0] offset,
    input  logic                [  APB_DATA_W-1:0] pwdata,
    input  logic                                   strobe_error,
    input  logic                                   register_write,
    input  logic                [NUM_CHANNELS-1:0] locked,
    input  logic                [ NODE_TIME_W-1:0] now_time,
           wr_node_host_if.regs                    node_memory,
    output logic                                   hit,
    output logic                                   read_only,
    output logic                                   wait_state,
    output logic                                   load_locked,
    output logic                [  APB_DATA_W-1:0] read_data,
    output logic                                   load_write,
    output logic                [   CHANNEL_W-1:0] load_channel,
    output logic                                   load_fresh,
    output logic                                   load_valid,
    output logic                [       NCO_W-1:0] load_frequency
);

  // Register offsets
  localparam logic [7:0] A_NODE_CTRL = 8'h74;
  localparam logic [7:0] A_MAX_AGE = 8'h78;
  localparam logic [7:0] A_NODE_LOAD = 8'h7C;
  localparam logic [7:0] A_NODE_STATUS = 8'h80;
  localparam logic [7:0] A_NODE_INDEX = 8'h84;
  localparam logic [7:0] A_NODE_FREQ = 8'h88;
  localparam logic [7:0] A_NODE_TIME = 8'h8C;
  localparam logic [7:0] A_NODE_WRITE = 8'h90;

  localparam int unsigned CTRL_UPDATE = 0;
  localparam int unsigned CTRL_CLEAR = 1;
  localparam int unsigned TIME_FRESH = 30;
  localparam int unsigned TIME_VALID = 31;
  localparam int unsigned LOAD_CHANNEL_LSB = 8;

  logic                        update_enable;
  logic        [MAX_AGE_W-1:0] max_age;
  logic        [   NODE_W-1:0] node_index;
  logic        [          1:0] node_status;
  node_entry_t                 holding;
  node_entry_t                 captured;
  logic                        captured_fresh;
  logic                        node_done;

  // Decode the window
  always_comb begin
    hit = 1'b0;
    read_only = 1'b0;
    if (select) begin
      unique case (offset)
        A_NODE_STATUS: begin
          hit = 1'b1;
          read_only = 1'b1;
        end
        A_NODE_CTRL, A_MAX_AGE, A_NODE_LOAD, A_NODE_INDEX, A_NODE_FREQ, A_NODE_TIME,
        A_NODE_WRITE: begin
          hit = 1'b1;
        end
        default: ;
      endcase
    end
  end

  // Pick the accesses that go to the memory
  logic read_frequency;
  logic load;
  logic write_entry;

  assign read_frequency = select && !pwrite && (offset == A_NODE_FREQ);
  assign load = select && pwrite && (offset == A_NODE_LOAD) && !strobe_error;
  assign write_entry = select && pwrite && (offset == A_NODE_WRITE) && !strobe_error;
  assign load_channel = pwdata[LOAD_CHANNEL_LSB+:CHANNEL_W];
  assign load_locked = load && locked[load_channel];

  // Hold the request until done, and answer in the cycle after it
  assign wait_state = access && (read_frequency || (load && !load_locked) || write_entry) &&
      !node_done;
  assign node_memory.request = wait_state;
  assign node_memory.kind = write_entry ? NODE_WRITE : NODE_READ;
  assign node_memory.node = read_frequency ? node_index : pwdata[NODE_W-1:0];
  assign node_memory.write_entry = holding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      node_done <= 1'b0;
    end else begin
      node_done <= node_memory.done;
    end
  end

  // Copy a loaded entry into the channel's shadow words
  assign load_write = node_memory.done && load;
  assign load_fresh = node_memory.read_fresh;
  assign load_valid = node_memory.read_entry.valid;
  assign load_frequency = node_memory.read_entry.frequency;

  // Capture the entry and keep the load's outcome
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      captured <= '0;
      captured_fresh <= 1'b0;
      node_status <= '0;
    end else begin
      if (node_memory.done && read_frequency) begin
        captured <= node_memory.read_entry;
        captured_fresh <= node_memory.read_fresh;
      end
      if (load_write) begin
        node_status <= {node_memory.read_entry.valid, node_memory.read_fresh};
      end
    end
  end

  // Write settings and holding registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_enable <= 1'b1;
      max_age <= '0;
      node_index <= '0;
      holding <= '0;
      node_memory.clear <= 1'b0;
    end else begin
      node_memory.clear <= register_write && (offset == A_NODE_CTRL) && pwdata[CTRL_CLEAR];
      if (register_write) begin
        unique case (offset)
          A_NODE_CTRL: update_enable <= pwdata[CTRL_UPDATE];
          A_MAX_AGE: max_age <= pwdata[MAX_AGE_W-1:0];
          A_NODE_INDEX: node_index <= pwdata[NODE_W-1:0];
          A_NODE_FREQ: holding.frequency <= pwdata;
          A_NODE_TIME: begin
            holding.stamp_time <= pwdata[NODE_TIME_W-1:0];
            holding.valid <= pwdata[TIME_VALID];
          end
          default: ;
        endcase
      end
    end
  end

  assign node_memory.update_enable = update_enable;
  assign node_memory.max_age = max_age;
  assign node_memory.now_time = now_time;

  // Select read data
  always_comb begin
    read_data = '0;
    unique case (offset)
      A_NODE_CTRL: read_data = {31'd0, update_enable};
      A_MAX_AGE: read_data = {{(APB_DATA_W - MAX_AGE_W) {1'b0}}, max_age};
      A_NODE_STATUS: read_data = {30'd0, node_status};
      A_NODE_INDEX: read_data = {{(APB_DATA_W - NODE_W) {1'b0}}, node_index};
      A_NODE_FREQ: read_data = captured.frequency;
      A_NODE_TIME: begin
        read_data = {{(APB_DATA_W - NODE_TIME_W) {1'b0}}, captured.stamp_time};
        read_data[TIME_FRESH] = captured_fresh;
        read_data[TIME_VALID] = captured.valid;
      end
      default: read_data = '0;
    endcase
  end

endmodule

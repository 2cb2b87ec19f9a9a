// Polyphase channelizer

module wr_chan
  import wr_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          wr_sample_if.sink samples,
          wr_frame_if.chan  frames
);

  localparam int unsigned HISTORY_DEPTH = 384;
  localparam int unsigned HISTORY_ADDR_W = $clog2(HISTORY_DEPTH);
  localparam int unsigned HISTORY_W = 2 * SAMPLE_W;
  localparam int unsigned BRANCHES = NUM_CHANNELS;
  localparam int unsigned BRANCH_W = CHANNEL_W;
  localparam int unsigned MAC_W = 20;
  localparam int unsigned WORK_W = 22;
  localparam int unsigned OUTPUT_W = 2 * CHAN_SAMPLE_W;
  localparam int unsigned OUTPUT_DEPTH = 2 * NUM_CHANNELS;

  logic                             write_enable;
  logic        [HISTORY_ADDR_W-1:0] write_addr;
  logic        [     HISTORY_W-1:0] write_data;
  logic                             read_enable;
  logic        [HISTORY_ADDR_W-1:0] read_addr;
  logic        [     HISTORY_W-1:0] read_data;

  logic                             frame_pending;
  logic        [HISTORY_ADDR_W-1:0] frame_start_addr;
  logic        [      BRANCH_W-1:0] frame_branch;
  logic        [HISTORY_ADDR_W-1:0] frame_unwritten;
  logic        [       STAMP_W-1:0] frame_stamp;
  logic        [        GAIN_W-1:0] frame_gain;

  logic                             busy;
  logic                             pass_start;
  logic                             pass_reading;
  logic        [HISTORY_ADDR_W-1:0] pass_reads;
  logic        [       STAMP_W-1:0] pass_stamp;
  logic        [        GAIN_W-1:0] pass_gain;
  logic        [       FRAME_W-1:0] frame_count;

  logic                             mac_valid;
  logic                             mac_first;
  logic                             mac_last;
  logic        [      BRANCH_W-1:0] mac_branch;
  logic signed [         MAC_W-1:0] mac_i;
  logic signed [         MAC_W-1:0] mac_q;

  logic                             out_write;
  logic                             out_last;
  logic        [     CHANNEL_W-1:0] out_channel;
  logic signed [ CHAN_SAMPLE_W-1:0] out_i;
  logic signed [ CHAN_SAMPLE_W-1:0] out_q;
  logic        [      OUTPUT_W-1:0] buffer_data;

  // verilator lint_off UNUSEDSIGNAL
  // The write port never reads
  logic        [      OUTPUT_W-1:0] write_port_data;
  // verilator lint_on UNUSEDSIGNAL

  // Rotate and store input samples
  wr_chan_intake #(
      .HISTORY_DEPTH (HISTORY_DEPTH),
      .HISTORY_ADDR_W(HISTORY_ADDR_W),
      .BRANCH_W      (BRANCH_W)
  ) u_intake (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (samples.valid),
      .in_ready        (samples.ready),
      .in_i            (samples.i),
      .in_q            (samples.q),
      .in_frame_end    (samples.frame_end),
      .in_stamp        (samples.stamp),
      .in_gain         (samples.gain),
      .pass_start      (pass_start),
      .pass_reading    (pass_reading),
      .pass_reads      (pass_reads),
      .write_enable    (write_enable),
      .write_addr      (write_addr),
      .write_data      (write_data),
      .frame_pending   (frame_pending),
      .frame_start_addr(frame_start_addr),
      .frame_branch    (frame_branch),
      .frame_unwritten (frame_unwritten),
      .frame_stamp     (frame_stamp),
      .frame_gain      (frame_gain)
  );

  // Sample history, written ahead of the pass that reads it
  wr_ram_1p #(
      .WIDTH(HISTORY_W),
      .DEPTH(HISTORY_DEPTH)
  ) u_history (
      .clk  (clk),
      .en   (write_enable || read_enable),
      .we   (write_enable),
      .addr (write_enable ? write_addr : read_addr),
      .wdata(write_data),
      .wmask({HISTORY_W{1'b1}}),
      .rdata(read_data)
  );

  // Start a pass when the previous frame is out
  assign pass_start = frame_pending && !busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (pass_start) begin
      busy <= 1'b1;
    end else if (out_last) begin
      busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      pass_stamp <= frame_stamp;
      pass_gain  <= frame_gain;
    end
  end

  wr_chan_filter #(
      .HISTORY_DEPTH (HISTORY_DEPTH),
      .HISTORY_ADDR_W(HISTORY_ADDR_W),
      .BRANCHES      (BRANCHES),
      .BRANCH_W      (BRANCH_W),
      .MAC_W         (MAC_W)
  ) u_filter (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (pass_start),
      .start_addr  (frame_start_addr),
      .start_branch(frame_branch),
      .unwritten   (frame_unwritten),
      .write_busy  (write_enable),
      .reading     (pass_reading),
      .reads       (pass_reads),
      .read_enable (read_enable),
      .read_addr   (read_addr),
      .read_data   (read_data),
      .mac_valid   (mac_valid),
      .mac_first   (mac_first),
      .mac_last    (mac_last),
      .mac_branch  (mac_branch),
      .mac_i       (mac_i),
      .mac_q       (mac_q)
  );

  // Branch sums and transform
  wr_chan_fft #(
      .BRANCHES(BRANCHES),
      .BRANCH_W(BRANCH_W),
      .MAC_W   (MAC_W),
      .WORK_W  (WORK_W)
  ) u_fft (
      .clk        (clk),
      .rst_n      (rst_n),
      .mac_valid  (mac_valid),
      .mac_first  (mac_first),
      .mac_last   (mac_last),
      .mac_branch (mac_branch),
      .mac_i      (mac_i),
      .mac_q      (mac_q),
      .out_write  (out_write),
      .out_last   (out_last),
      .out_channel(out_channel),
      .out_i      (out_i),
      .out_q      (out_q)
  );

  // Two-frame output buffer, bank = frame number bit 0
  wr_ram_2p #(
      .WIDTH(OUTPUT_W),
      .DEPTH(OUTPUT_DEPTH)
  ) u_output (
      .clk    (clk),
      .a_en   (out_write),
      .a_we   (1'b1),
      .a_addr ({frame_count[0], out_channel}),
      .a_wdata({out_q, out_i}),
      .a_wmask({OUTPUT_W{1'b1}}),
      .a_rdata(write_port_data),
      .b_en   (frames.rd_en),
      .b_we   (1'b0),
      .b_addr ({frames.rd_bank, frames.rd_channel}),
      .b_wdata('0),
      .b_wmask('0),
      .b_rdata(buffer_data)
  );

  assign frames.rd_i = buffer_data[0+:CHAN_SAMPLE_W];
  assign frames.rd_q = buffer_data[CHAN_SAMPLE_W+:CHAN_SAMPLE_W];

  // Announce the frame after its last output is written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_count  <= '0;
      frames.done  <= 1'b0;
      frames.bank  <= 1'b0;
      frames.frame <= '0;
      frames.stamp <= '0;
      frames.gain  <= '0;
    end else begin
      frames.done <= out_last;
      if (out_last) begin
        frame_count  <= frame_count + 1'b1;
        frames.bank  <= frame_count[0];
        frames.frame <= frame_count;
        frames.stamp <= pass_stamp;
        frames.gain  <= pass_gain;
      end
    end
  end

endmodule

// Polyphase channelizer for both antennas

module wr_chan
  import wr_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
           wr_sample_if.sink samples,
           wr_sample_if.sink samples_b,
    // verilator lint_off UNUSEDSIGNAL
    // Only B_ENABLE and B_LOSS_FRAMES reach the channelizer
    input  global_cfg_t      global_cfg,
    // verilator lint_on UNUSEDSIGNAL
           wr_frame_if.chan  frames,
    output logic             b_slip,
    output logic             b_lost,
    output logic             b_paired
);

  localparam int unsigned HISTORY_DEPTH = 384;
  localparam int unsigned HISTORY_ADDR_W = $clog2(HISTORY_DEPTH);
  localparam int unsigned HISTORY_W = 2 * SAMPLE_W;
  localparam int unsigned BRANCHES = NUM_CHANNELS;
  localparam int unsigned BRANCH_W = CHANNEL_W;
  localparam int unsigned MAC_W = 20;
  localparam int unsigned WORK_W = 22;
  localparam int unsigned OUTPUT_W = 2 * CHAN_SAMPLE_W;
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned OUTPUT_DEPTH = BANKS * NUM_CHANNELS;
  localparam int unsigned DUE_W = $clog2(2 * CHAN_FRAME_DELAY);
  localparam int unsigned ENDS_W = BANK_W + 1;

  // Lane of a pass: A first, then B, in every frame
  localparam logic LANE_A = 1'b0;
  localparam logic LANE_B = 1'b1;

  // Antenna A intake and history
  logic                             a_accept;
  logic                             write_enable;
  logic        [HISTORY_ADDR_W-1:0] write_addr;
  logic        [     HISTORY_W-1:0] write_data;
  logic        [     HISTORY_W-1:0] read_data;
  logic                             frame_pending;
  logic        [HISTORY_ADDR_W-1:0] frame_start_addr;
  logic        [      BRANCH_W-1:0] frame_branch;
  logic        [HISTORY_ADDR_W-1:0] frame_unwritten;
  logic        [       STAMP_W-1:0] frame_stamp;
  logic        [        GAIN_W-1:0] frame_gain;
  logic                             end_allowed;

  // Antenna B pairing, intake and history
  logic                             paired_valid;
  logic                             paired_ready;
  logic signed [      SAMPLE_W-1:0] paired_i;
  logic signed [      SAMPLE_W-1:0] paired_q;
  logic                             paired_frame_end;
  logic        [        GAIN_W-1:0] paired_gain;
  logic                             paired_present;
  logic                             write_enable_b;
  logic        [HISTORY_ADDR_W-1:0] write_addr_b;
  logic        [     HISTORY_W-1:0] write_data_b;
  logic        [     HISTORY_W-1:0] read_data_b;
  logic                             frame_pending_b;
  logic        [HISTORY_ADDR_W-1:0] frame_start_addr_b;
  logic        [      BRANCH_W-1:0] frame_branch_b;
  logic        [HISTORY_ADDR_W-1:0] frame_unwritten_b;
  logic                             frame_present_b;
  logic        [        GAIN_W-1:0] frame_gain_b;

  // Pass scheduling and the filter
  logic                             next_lane;
  logic                             pass_lane;
  logic        [        BANK_W-1:0] pass_bank;
  logic        [        BANK_W-1:0] pass_frame_a;
  logic        [        BANK_W-1:0] pass_frame_b;
  logic                             busy;
  logic                             start_a;
  logic                             start_b;
  logic                             pass_start;
  logic        [HISTORY_ADDR_W-1:0] start_addr;
  logic        [      BRANCH_W-1:0] start_branch;
  logic        [HISTORY_ADDR_W-1:0] start_unwritten;
  logic                             pass_reading;
  logic        [HISTORY_ADDR_W-1:0] pass_reads;
  logic                             read_enable;
  logic        [HISTORY_ADDR_W-1:0] read_addr;
  logic        [     HISTORY_W-1:0] pass_data;

  logic                             mac_valid;
  logic                             mac_first;
  logic                             mac_last;
  logic        [      BRANCH_W-1:0] mac_branch;
  logic signed [         MAC_W-1:0] mac_i;
  logic signed [         MAC_W-1:0] mac_q;

  // Transform and output buffer
  logic                             fft_lane;
  logic        [        BANK_W-1:0] fft_bank;
  logic                             out_write;
  // verilator lint_off UNUSEDSIGNAL
  // Only the bound checker reads the end of an output step
  logic                             out_last;
  // verilator lint_on UNUSEDSIGNAL
  logic        [     CHANNEL_W-1:0] out_channel;
  logic signed [ CHAN_SAMPLE_W-1:0] out_i;
  logic signed [ CHAN_SAMPLE_W-1:0] out_q;
  logic        [    2*OUTPUT_W-1:0] buffer_data;
  logic        [        BANK_W-1:0] bank_map           [    2];
  // verilator lint_off UNUSEDSIGNAL
  // The write port never reads
  logic        [    2*OUTPUT_W-1:0] write_port_data;
  // verilator lint_on UNUSEDSIGNAL

  // Frame records and the fixed delay
  logic        [       STAMP_W-1:0] meta_stamp         [BANKS];
  logic        [        GAIN_W-1:0] meta_gain          [BANKS];
  logic        [        GAIN_W-1:0] meta_gain_b        [BANKS];
  logic        [         BANKS-1:0] meta_present;
  logic        [         DUE_W-1:0] now;
  logic        [         DUE_W-1:0] due                [BANKS];
  logic        [        ENDS_W-1:0] ends_taken;
  logic        [       FRAME_W-1:0] frame_count;
  logic                             frame_due;

  // Take A's frame end only once the previous frame's B pass has started, which bounds the work
  // ahead of every frame and keeps its announcement at the fixed delay
  assign end_allowed = (next_lane == LANE_A) && !frame_pending;
  assign a_accept    = samples.valid && samples.ready;

  // Rotate and store A's samples
  wr_chan_intake #(
      .HISTORY_DEPTH (HISTORY_DEPTH),
      .HISTORY_ADDR_W(HISTORY_ADDR_W),
      .BRANCH_W      (BRANCH_W),
      .TAG_W         (STAMP_W)
  ) u_intake (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (samples.valid),
      .in_ready        (samples.ready),
      .in_i            (samples.i),
      .in_q            (samples.q),
      .in_frame_end    (samples.frame_end),
      .in_tag          (samples.stamp),
      .in_gain         (samples.gain),
      .end_allowed     (end_allowed),
      .pass_start      (start_a),
      .pass_reading    (pass_reading && (pass_lane == LANE_A)),
      .pass_reads      (pass_reads),
      .write_enable    (write_enable),
      .write_addr      (write_addr),
      .write_data      (write_data),
      .frame_pending   (frame_pending),
      .frame_start_addr(frame_start_addr),
      .frame_branch    (frame_branch),
      .frame_unwritten (frame_unwritten),
      .frame_tag       (frame_stamp),
      .frame_gain      (frame_gain)
  );

  wr_ram_1p #(
      .WIDTH(HISTORY_W),
      .DEPTH(HISTORY_DEPTH)
  ) u_history (
      .clk  (clk),
      .en   (write_enable || (read_enable && (pass_lane == LANE_A))),
      .we   (write_enable),
      .addr (write_enable ? write_addr : read_addr),
      .wdata(write_data),
      .wmask({HISTORY_W{1'b1}}),
      .rdata(read_data)
  );

  // Pair B's samples with A's by count
  wr_chan_pair u_pair (
      .clk          (clk),
      .rst_n        (rst_n),
      .b_enable     (global_cfg.b_enable),
      .loss_frames  (global_cfg.b_loss_frames),
      .in_valid     (samples_b.valid),
      .in_ready     (samples_b.ready),
      .in_i         (samples_b.i),
      .in_q         (samples_b.q),
      .in_gain      (samples_b.gain),
      .a_accept     (a_accept),
      .a_frame_end  (samples.frame_end),
      .out_valid    (paired_valid),
      .out_ready    (paired_ready),
      .out_i        (paired_i),
      .out_q        (paired_q),
      .out_frame_end(paired_frame_end),
      .out_gain     (paired_gain),
      .out_present  (paired_present),
      .b_slip       (b_slip),
      .b_lost       (b_lost),
      .b_paired     (b_paired)
  );

  // Rotate and store B's paired values
  wr_chan_intake #(
      .HISTORY_DEPTH (HISTORY_DEPTH),
      .HISTORY_ADDR_W(HISTORY_ADDR_W),
      .BRANCH_W      (BRANCH_W),
      .TAG_W         (1)
  ) u_intake_b (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (paired_valid),
      .in_ready        (paired_ready),
      .in_i            (paired_i),
      .in_q            (paired_q),
      .in_frame_end    (paired_frame_end),
      .in_tag          (paired_present),
      .in_gain         (paired_gain),
      .end_allowed     (1'b1),
      .pass_start      (start_b),
      .pass_reading    (pass_reading && (pass_lane == LANE_B)),
      .pass_reads      (pass_reads),
      .write_enable    (write_enable_b),
      .write_addr      (write_addr_b),
      .write_data      (write_data_b),
      .frame_pending   (frame_pending_b),
      .frame_start_addr(frame_start_addr_b),
      .frame_branch    (frame_branch_b),
      .frame_unwritten (frame_unwritten_b),
      .frame_tag       (frame_present_b),
      .frame_gain      (frame_gain_b)
  );

  wr_ram_1p #(
      .WIDTH(HISTORY_W),
      .DEPTH(HISTORY_DEPTH)
  ) u_history_b (
      .clk  (clk),
      .en   (write_enable_b || (read_enable && (pass_lane == LANE_B))),
      .we   (write_enable_b),
      .addr (write_enable_b ? write_addr_b : read_addr),
      .wdata(write_data_b),
      .wmask({HISTORY_W{1'b1}}),
      .rdata(read_data_b)
  );

  // Alternate A and B passes, each once its frame is in and the filter is free
  assign start_a    = frame_pending && !busy && (next_lane == LANE_A);
  assign start_b    = frame_pending_b && !busy && (next_lane == LANE_B);
  assign pass_start = start_a || start_b;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy         <= 1'b0;
      next_lane    <= LANE_A;
      pass_lane    <= LANE_A;
      pass_frame_a <= '0;
      pass_frame_b <= '0;
    end else begin
      if (pass_start) begin
        busy      <= 1'b1;
        next_lane <= !next_lane;
        pass_lane <= next_lane;
      end else if (mac_valid && mac_last) begin
        busy <= 1'b0;
      end
      if (start_a) begin
        pass_frame_a <= pass_frame_a + 1'b1;
      end
      if (start_b) begin
        pass_frame_b <= pass_frame_b + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      pass_bank <= start_a ? pass_frame_a : pass_frame_b;
    end
  end

  // Keep each frame's stamp, gains and B presence by bank
  always_ff @(posedge clk) begin
    if (start_a) begin
      meta_stamp[pass_frame_a] <= frame_stamp;
      meta_gain[pass_frame_a]  <= frame_gain;
    end
    if (start_b) begin
      meta_gain_b[pass_frame_b]  <= frame_gain_b;
      meta_present[pass_frame_b] <= frame_present_b;
    end
  end

  assign start_addr      = start_b ? frame_start_addr_b : frame_start_addr;
  assign start_branch    = start_b ? frame_branch_b : frame_branch;
  assign start_unwritten = start_b ? frame_unwritten_b : frame_unwritten;
  assign pass_data       = (pass_lane == LANE_B) ? read_data_b : read_data;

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
      .start_addr  (start_addr),
      .start_branch(start_branch),
      .unwritten   (start_unwritten),
      .write_busy  ((pass_lane == LANE_B) ? write_enable_b : write_enable),
      .reading     (pass_reading),
      .reads       (pass_reads),
      .read_enable (read_enable),
      .read_addr   (read_addr),
      .read_data   (pass_data),
      .mac_valid   (mac_valid),
      .mac_first   (mac_first),
      .mac_last    (mac_last),
      .mac_branch  (mac_branch),
      .mac_i       (mac_i),
      .mac_q       (mac_q)
  );

  // Branch sums and transform, the transform of one pass beside the filter of the next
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

  always_ff @(posedge clk) begin
    if (mac_valid && mac_last) begin
      fft_lane <= pass_lane;
      fft_bank <= pass_bank;
    end
  end

  // Four banks of A and B words, by frame number modulo 4; a read names one of the two
  // announced frames by bit 0, which maps to the bank that holds it
  wr_ram_2p #(
      .WIDTH(2 * OUTPUT_W),
      .DEPTH(OUTPUT_DEPTH)
  ) u_output (
      .clk(clk),
      .a_en(out_write),
      .a_we(1'b1),
      .a_addr({fft_bank, out_channel}),
      .a_wdata({out_q, out_i, out_q, out_i}),
      .a_wmask((fft_lane == LANE_B) ? {{OUTPUT_W{1'b1}}, {OUTPUT_W{1'b0}}} :
                                      {{OUTPUT_W{1'b0}}, {OUTPUT_W{1'b1}}}),
      .a_rdata(write_port_data),
      .b_en(frames.rd_en),
      .b_we(1'b0),
      .b_addr({bank_map[frames.rd_bank], frames.rd_channel}),
      .b_wdata('0),
      .b_wmask('0),
      .b_rdata(buffer_data)
  );

  assign frames.rd_i   = buffer_data[0+:CHAN_SAMPLE_W];
  assign frames.rd_q   = buffer_data[CHAN_SAMPLE_W+:CHAN_SAMPLE_W];
  assign frames.rd_i_b = buffer_data[OUTPUT_W+:CHAN_SAMPLE_W];
  assign frames.rd_q_b = buffer_data[OUTPUT_W+CHAN_SAMPLE_W+:CHAN_SAMPLE_W];

  // Note when each frame falls due, a fixed delay after A's frame end entered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now        <= '0;
      ends_taken <= '0;
    end else begin
      now <= now + 1'b1;
      if (a_accept && samples.frame_end) begin
        ends_taken <= ends_taken + 1'b1;
      end
    end
  end

  // The pulse is registered, so it is set one cycle before it shows
  always_ff @(posedge clk) begin
    if (a_accept && samples.frame_end) begin
      due[ends_taken[BANK_W-1:0]] <= now + DUE_W'(CHAN_FRAME_DELAY - 1);
    end
  end

  assign frame_due = (ends_taken != frame_count[ENDS_W-1:0])
      && (now == due[frame_count[BANK_W-1:0]]);

  // Announce the frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_count   <= '0;
      bank_map[0]   <= BANK_W'(0);
      bank_map[1]   <= BANK_W'(1);
      frames.done   <= 1'b0;
      frames.frame  <= '0;
      frames.stamp  <= '0;
      frames.gain   <= '0;
      frames.gain_b <= GAIN_RESET;
    end else begin
      frames.done <= frame_due;
      if (frame_due) begin
        frame_count              <= frame_count + 1'b1;
        bank_map[frame_count[0]] <= frame_count[BANK_W-1:0];
        frames.frame             <= frame_count;
        frames.stamp             <= meta_stamp[frame_count[BANK_W-1:0]];
        frames.gain              <= meta_gain[frame_count[BANK_W-1:0]];
        frames.gain_b            <= meta_gain_b[frame_count[BANK_W-1:0]];
      end
    end
  end

  // Keep the bank and B's presence unreset, because every unit reads them only with the pulse,
  // while the gain histories read the frame number and gains between pulses
  always_ff @(posedge clk) begin
    if (frame_due) begin
      frames.bank      <= frame_count[0];
      frames.b_present <= meta_present[frame_count[BANK_W-1:0]];
    end
  end

endmodule

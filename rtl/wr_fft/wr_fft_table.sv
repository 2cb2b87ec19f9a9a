// Search request table with earliest-deadline selection

module wr_fft_table
  import wr_pkg::*;
  import wr_fft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Requests from the ring
    input  logic                        req_valid,
    output logic                        req_ready,
    input  window_req_t                 req,
    input  logic                        clear_valid,
    input  logic        [CHANNEL_W-1:0] clear_channel,
    output logic                        missed_window,

    // Job to the engine
    input  logic     engine_ready,
    output logic     job_valid,
    output fft_job_t job,
    output logic     busy
);

  typedef struct packed {
    logic                 valid;
    logic [FRAME_W-1:0]   deadline;
    logic [CHANNEL_W-1:0] channel;
  } candidate_t;

  // Entry state
  logic [NUM_CHANNELS-1:0] entry_valid;
  logic [     FRAME_W-1:0] entry_deadline   [NUM_CHANNELS];
  logic                    accept;
  logic                    start;
  logic                    launching;
  logic [   CHANNEL_W-1:0] launch_channel;
  logic [     FRAME_W-1:0] launch_deadline;
  logic                    selected_valid;
  logic [   CHANNEL_W-1:0] selected_channel;

  // A clear in the same cycle as a request of that channel wins, because the request is older
  assign req_ready = 1'b1;
  assign accept = req_valid && !(clear_valid && clear_channel == req.channel);
  assign busy = (entry_valid != '0) || launching;

  // Start the selected entry when the engine is free; a request landing on it waits a cycle
  assign start = engine_ready && !launching && selected_valid && entry_valid[selected_channel] &&
                 !(req_valid && req.channel == selected_channel) &&
                 !(clear_valid && clear_channel == selected_channel);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid   <= '0;
      missed_window <= 1'b0;
    end else begin
      missed_window <= accept && entry_valid[req.channel];
      if (clear_valid) begin
        entry_valid[clear_channel] <= 1'b0;
      end
      if (start) begin
        entry_valid[selected_channel] <= 1'b0;
      end
      if (accept) begin
        entry_valid[req.channel] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        entry_deadline[channel] <= '0;
      end
    end else if (accept) begin
      entry_deadline[req.channel] <= req.end_frame + FRAME_W'(HIT_APPLY_FRAMES);
    end
  end

  // Request fields that the engine needs, one word per channel
  fft_payload_t write_payload;
  fft_payload_t read_payload;
  fft_combine_t write_combine;
  fft_combine_t read_combine;
  fft_aid_t     write_aid;
  fft_aid_t     read_aid;

  always_comb begin
    write_payload.epoch              = req.epoch;
    write_payload.log2_points        = req.log2_points;
    write_payload.end_word           = req.end_word;
    write_payload.scale_first        = req.scale_first;
    write_payload.scale_second       = req.scale_second;
    write_payload.end_stamp          = req.end_stamp;
    write_payload.search_range       = req.search_range;
    write_payload.threshold          = req.threshold;
    write_combine.combined           = req.combined;
    write_combine.lane1_present      = req.lane1_present;
    write_combine.lane1_scale_first  = req.lane1_scale_first;
    write_combine.lane1_scale_second = req.lane1_scale_second;
    write_aid.aid_active             = req.aid_active;
    write_aid.aid_frequency          = req.aid_frequency;
    write_aid.aid_range              = req.aid_range;
    write_aid.aid_threshold          = req.aid_threshold;
  end

  // Port A only writes
  /* verilator lint_off UNUSEDSIGNAL */
  fft_payload_t unused_a_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  wr_ram_2p #(
      .WIDTH($bits(fft_payload_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_payload (
      .clk    (clk),
      .a_en   (accept),
      .a_we   (1'b1),
      .a_addr (req.channel),
      .a_wdata(write_payload),
      .a_wmask('1),
      .a_rdata(unused_a_rdata),
      .b_en   (start),
      .b_we   (1'b0),
      .b_addr (selected_channel),
      .b_wdata('0),
      .b_wmask('0),
      .b_rdata(read_payload)
  );

  // A separate memory keeps both within the size that stays in flops
  /* verilator lint_off UNUSEDSIGNAL */
  fft_combine_t unused_combine_a_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  wr_ram_2p #(
      .WIDTH($bits(fft_combine_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_combine (
      .clk    (clk),
      .a_en   (accept),
      .a_we   (1'b1),
      .a_addr (req.channel),
      .a_wdata(write_combine),
      .a_wmask('1),
      .a_rdata(unused_combine_a_rdata),
      .b_en   (start),
      .b_we   (1'b0),
      .b_addr (selected_channel),
      .b_wdata('0),
      .b_wmask('0),
      .b_rdata(read_combine)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  fft_aid_t unused_aid_a_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  wr_ram_2p #(
      .WIDTH($bits(fft_aid_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_aid (
      .clk    (clk),
      .a_en   (accept),
      .a_we   (1'b1),
      .a_addr (req.channel),
      .a_wdata(write_aid),
      .a_wmask('1),
      .a_rdata(unused_aid_a_rdata),
      .b_en   (start),
      .b_we   (1'b0),
      .b_addr (selected_channel),
      .b_wdata('0),
      .b_wmask('0),
      .b_rdata(read_aid)
  );

  // Hand the payload over one cycle after the start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launching       <= 1'b0;
      launch_channel  <= '0;
      launch_deadline <= '0;
    end else begin
      launching       <= start;
      launch_channel  <= selected_channel;
      launch_deadline <= entry_deadline[selected_channel];
    end
  end

  assign job_valid = launching;

  always_comb begin
    job           = '0;
    job.channel   = launch_channel;
    job.end_frame = launch_deadline - FRAME_W'(HIT_APPLY_FRAMES);
    job.payload   = read_payload;
    job.combine   = read_combine;
    job.aid       = read_aid;
  end

  // Earliest deadline first, ties to the lower channel, one register per tree level
  function automatic candidate_t earlier(input candidate_t low, input candidate_t high);
    logic signed [FRAME_W-1:0] difference;
    difference = $signed(high.deadline - low.deadline);
    if (low.valid && (!high.valid || difference >= 0)) begin
      earlier = low;
    end else begin
      earlier = high;
    end
  endfunction

  // The tree is a heap: node n has children 2n + 1 and 2n + 2, and the leaves follow the nodes
  localparam int unsigned NODES = NUM_CHANNELS - 1;

  candidate_t leaves[NUM_CHANNELS];
  candidate_t nodes[NODES];
  candidate_t heap[NODES+NUM_CHANNELS];

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      leaves[channel].valid    = entry_valid[channel];
      leaves[channel].deadline = entry_deadline[channel];
      leaves[channel].channel  = CHANNEL_W'(channel);
    end
    for (int index = 0; index < NODES + NUM_CHANNELS; index++) begin
      heap[index] = (index < NODES) ? nodes[index] : leaves[index-NODES];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int node = 0; node < NODES; node++) begin
        nodes[node] <= '0;
      end
    end else begin
      for (int node = 0; node < NODES; node++) begin
        nodes[node] <= earlier(heap[2*node+1], heap[2*node+2]);
      end
    end
  end

  assign selected_valid   = nodes[0].valid;
  assign selected_channel = nodes[0].channel;

endmodule

// Shared Viterbi decoder

module wr_vit
  import wr_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          wr_tap_if.sink     taps,
          wr_vitjob_if.vit   jobs,
          wr_payload_if.vit  payload,
          wr_event_if.source events
);

  localparam int unsigned STATE_W = 6;
  localparam int unsigned STATES = 1 << STATE_W;
  localparam int unsigned WORD_W = 9;
  localparam int unsigned BUFFER_W = 32;
  localparam int unsigned SURVIVOR_DEPTH = 2048;
  localparam int unsigned SURVIVOR_W = $clog2(SURVIVOR_DEPTH);
  localparam int unsigned BITS_W = AXI_DATA_W;
  localparam int unsigned BITS_DEPTH = 32;
  localparam int unsigned BITS_ADDR_W = $clog2(BITS_DEPTH);
  localparam int unsigned QUEUE_DEPTH = NUM_CHANNELS;
  localparam int unsigned JOB_W = $bits(vit_job_t);
  localparam int unsigned FRAME_OVERHEAD_STEPS = HEADER_BITS + CRC_BITS + TAIL_BITS;
  localparam int unsigned BYTE_INDEX_W = 3;

  typedef enum logic [2:0] {
    SQ_IDLE    = 3'd0,
    SQ_CHECK   = 3'd1,
    SQ_FORWARD = 3'd2,
    SQ_TRACE   = 3'd3,
    SQ_CLAIM   = 3'd4,
    SQ_PAYLOAD = 3'd5,
    SQ_REPORT  = 3'd6
  } sequence_state_e;

  // Clock gate
  logic gate_enable;
  logic engine_clk;
  logic engine_busy;

  // Job queues and epochs, on the free-running clock
  logic header_push;
  logic header_room;
  logic header_waiting;
  logic header_pop;
  vit_job_t header_head;
  logic frame_push;
  logic frame_room;
  logic frame_waiting;
  logic frame_pop;
  vit_job_t frame_head;
  logic [EPOCH_W-1:0] epoch_table[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] epoch_known;

  // Queue levels, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QUEUE_DEPTH+1)-1:0] header_count;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] frame_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sequencer
  sequence_state_e state;
  vit_job_t job;
  logic job_stale;
  logic [LENGTH_W-1:0] payload_length;
  logic release_pulse;
  logic claim_pulse;
  logic [BUF_ID_W-1:0] claimed_buffer;
  logic event_valid;
  event_t event_word;

  // Engine handshakes
  logic acs_start;
  logic acs_done;
  logic [STATE_W-1:0] best_state;
  /* verilator lint_off UNUSEDSIGNAL */
  logic acs_underrun;  // read by the bound checker only
  /* verilator lint_on UNUSEDSIGNAL */
  logic trace_start;
  logic trace_done;
  logic [HEADER_BITS-1:0] header;
  logic payload_start;
  logic payload_done;
  logic crc_good;

  // RAM ports
  logic acs_survivor_we;
  logic [SURVIVOR_W-1:0] acs_survivor_addr;
  logic [STATES-1:0] acs_survivor_wdata;
  logic trace_survivor_en;
  logic [SURVIVOR_W-1:0] trace_survivor_addr;
  logic [STATES-1:0] survivor_rdata;
  logic trace_bits_we;
  logic [BITS_ADDR_W-1:0] trace_bits_addr;
  logic [BITS_W-1:0] trace_bits_wdata;
  logic [BITS_W-1:0] trace_bits_wmask;
  logic payload_bits_en;
  logic [BITS_ADDR_W-1:0] payload_bits_addr;
  logic [BITS_W-1:0] bits_rdata;

  // Gate the engine while no job waits or runs; reset always clocks it
  assign engine_busy = (state != SQ_IDLE) || release_pulse || claim_pulse;
  assign gate_enable = !rst_n || header_waiting || frame_waiting || engine_busy;

  wr_clkgate u_clkgate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(1'b0),
      .gclk       (engine_clk)
  );

  // Accept jobs only out of reset
  assign jobs.job_ready = rst_n && header_room && frame_room;
  assign header_push    = jobs.job_valid && jobs.job_ready && !jobs.job.is_frame;
  assign frame_push     = jobs.job_valid && jobs.job_ready && jobs.job.is_frame;

  // Header jobs
  wr_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_header_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (header_push),
      .in_ready (header_room),
      .in_data  (jobs.job),
      .out_valid(header_waiting),
      .out_ready(header_pop),
      .out_data (header_head),
      .count    (header_count)
  );

  // Frame jobs
  wr_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_frame_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frame_push),
      .in_ready (frame_room),
      .in_data  (jobs.job),
      .out_valid(frame_waiting),
      .out_ready(frame_pop),
      .out_data (frame_head),
      .count    (frame_count)
  );

  // Follow each channel's epoch on the tap bus
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_known <= '0;
    end else if (taps.valid) begin
      epoch_known[taps.token.channel] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (taps.valid) begin
      epoch_table[taps.token.channel] <= taps.token.epoch;
    end
  end

  // Take header jobs first
  assign header_pop     = (state == SQ_IDLE) && header_waiting;
  assign frame_pop      = (state == SQ_IDLE) && !header_waiting && frame_waiting;

  // Drop a job whose channel has moved to a newer epoch
  assign job_stale      = epoch_known[job.channel] && (epoch_table[job.channel] != job.epoch);

  // Take the payload length from the job, never from the decoded header
  assign payload_length = LENGTH_W'((job.steps - STEP_W'(FRAME_OVERHEAD_STEPS)) >> BYTE_INDEX_W);

  assign acs_start      = (state == SQ_CHECK) && !job_stale;
  assign trace_start    = (state == SQ_FORWARD) && acs_done;
  assign payload_start  = (state == SQ_CLAIM) && (payload.free != '0);

  // Sequence one job at a time
  always_ff @(posedge engine_clk) begin
    if (!rst_n) begin
      state         <= SQ_IDLE;
      release_pulse <= 1'b0;
      claim_pulse   <= 1'b0;
      event_valid   <= 1'b0;
    end else begin
      release_pulse <= 1'b0;
      claim_pulse   <= 1'b0;
      case (state)
        SQ_IDLE: begin
          if (header_pop || frame_pop) begin
            state <= SQ_CHECK;
          end
        end
        SQ_CHECK: begin
          if (job_stale) begin
            release_pulse <= job.is_frame;
            state         <= SQ_IDLE;
          end else begin
            state <= SQ_FORWARD;
          end
        end
        SQ_FORWARD: begin
          if (acs_done) begin
            release_pulse <= job.is_frame;
            state         <= SQ_TRACE;
          end
        end
        SQ_TRACE: begin
          if (trace_done) begin
            if (job.is_frame) begin
              state <= SQ_CLAIM;
            end else begin
              event_valid <= 1'b1;
              state       <= SQ_REPORT;
            end
          end
        end
        SQ_CLAIM: begin
          if (payload_start) begin
            claim_pulse <= 1'b1;
            state       <= SQ_PAYLOAD;
          end
        end
        SQ_PAYLOAD: begin
          if (payload_done) begin
            event_valid <= 1'b1;
            state       <= SQ_REPORT;
          end
        end
        SQ_REPORT: begin
          if (events.ready) begin
            event_valid <= 1'b0;
            state       <= SQ_IDLE;
          end
        end
        default: begin
          state <= SQ_IDLE;
        end
      endcase
    end
  end

  // Job and result registers
  always_ff @(posedge engine_clk) begin
    if (header_pop) begin
      job <= header_head;
    end else if (frame_pop) begin
      job <= frame_head;
    end
    if (payload_start) begin
      claimed_buffer <= payload.free[0] ? BUF_ID_W'(0) : BUF_ID_W'(1);
    end
  end

  // Build the event
  always_ff @(posedge engine_clk) begin
    if ((state == SQ_TRACE) || (state == SQ_PAYLOAD)) begin
      event_word         <= '0;
      event_word.code    <= job.is_frame ? EV_DECODE_DONE : EV_HEADER;
      event_word.channel <= job.channel;
      event_word.epoch   <= job.epoch;
      event_word.frame   <= job.frame;
      event_word.data    <= 64'(header);
      event_word.aux[0]  <= job.is_frame && crc_good;
      event_word.aux[1]  <= job.is_frame;
      event_word.aux[2]  <= job.is_frame && claimed_buffer[0];
    end
  end

  assign events.valid         = event_valid;
  assign events.event_word    = event_word;
  assign jobs.release_valid   = release_pulse;
  assign jobs.release_channel = job.channel;
  assign payload.claim_valid  = claim_pulse;
  assign payload.claim_buffer = claimed_buffer;
  assign payload.beat_buffer  = claimed_buffer;

  // Forward pass
  wr_vit_acs #(
      .STATE_W   (STATE_W),
      .WORD_W    (WORD_W),
      .BUFFER_W  (BUFFER_W),
      .SURVIVOR_W(SURVIVOR_W)
  ) u_acs (
      .clk           (engine_clk),
      .rst_n         (rst_n),
      .start         (acs_start),
      .steps         (job.steps),
      .channel       (job.channel),
      .find_best     (!job.is_frame),
      .done          (acs_done),
      .best_state    (best_state),
      .rd_en         (jobs.rd_en),
      .rd_channel    (jobs.rd_channel),
      .rd_word       (jobs.rd_word),
      .rd_valid      (jobs.rd_valid),
      .rd_data       (jobs.rd_data),
      .survivor_we   (acs_survivor_we),
      .survivor_addr (acs_survivor_addr),
      .survivor_wdata(acs_survivor_wdata),
      .underrun      (acs_underrun)
  );

  // Survivors, one word a trellis step
  wr_ram_1p #(
      .WIDTH(STATES),
      .DEPTH(SURVIVOR_DEPTH)
  ) u_survivors (
      .clk  (engine_clk),
      .en   (acs_survivor_we || trace_survivor_en),
      .we   (acs_survivor_we),
      .addr (acs_survivor_we ? acs_survivor_addr : trace_survivor_addr),
      .wdata(acs_survivor_wdata),
      .wmask({STATES{1'b1}}),
      .rdata(survivor_rdata)
  );

  // Traceback, from state 0 for a frame and from the best state for a header
  wr_vit_trace #(
      .STATE_W    (STATE_W),
      .SURVIVOR_W (SURVIVOR_W),
      .BITS_W     (BITS_W),
      .BITS_ADDR_W(BITS_ADDR_W)
  ) u_trace (
      .clk           (engine_clk),
      .rst_n         (rst_n),
      .start         (trace_start),
      .steps         (job.steps),
      .start_state   (job.is_frame ? STATE_W'(0) : best_state),
      .is_frame      (job.is_frame),
      .done          (trace_done),
      .header        (header),
      .survivor_en   (trace_survivor_en),
      .survivor_addr (trace_survivor_addr),
      .survivor_rdata(survivor_rdata),
      .bits_we       (trace_bits_we),
      .bits_addr     (trace_bits_addr),
      .bits_wdata    (trace_bits_wdata),
      .bits_wmask    (trace_bits_wmask)
  );

  // Decoded bits, written backward and read forward
  wr_ram_1p #(
      .WIDTH(BITS_W),
      .DEPTH(BITS_DEPTH)
  ) u_bits (
      .clk  (engine_clk),
      .en   (trace_bits_we || payload_bits_en),
      .we   (trace_bits_we),
      .addr (trace_bits_we ? trace_bits_addr : payload_bits_addr),
      .wdata(trace_bits_wdata),
      .wmask(trace_bits_wmask),
      .rdata(bits_rdata)
  );

  // Payload beats and CRC
  wr_vit_payload #(
      .BITS_W     (BITS_W),
      .BITS_ADDR_W(BITS_ADDR_W)
  ) u_payload (
      .clk       (engine_clk),
      .rst_n     (rst_n),
      .start     (payload_start),
      .length    (payload_length),
      .header    (header),
      .done      (payload_done),
      .crc_good  (crc_good),
      .bits_en   (payload_bits_en),
      .bits_addr (payload_bits_addr),
      .bits_rdata(bits_rdata),
      .beat_valid(payload.beat_valid),
      .beat_ready(payload.beat_ready),
      .beat_data (payload.beat_data),
      .beat_last (payload.beat_last)
  );

endmodule

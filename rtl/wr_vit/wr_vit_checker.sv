// Decoder invariants

module wr_vit_checker
  import wr_pkg::*;
#(
    parameter int unsigned STATE_W = 3
) (
    input logic clk,
    input logic rst_n,

    // Gate and queues
    input logic               gate_enable,
    input logic               header_waiting,
    input logic               frame_waiting,
    input logic               engine_busy,
    input logic [STATE_W-1:0] state,

    // Jobs and soft buffer reads
    input logic              job_valid,
    input logic              job_ready,
    input logic              job_in_is_frame,
    input logic [STEP_W-1:0] job_in_steps,
    input logic              job_is_frame,
    input logic              rd_en,
    input logic [       8:0] rd_word,
    input logic              acs_underrun,
    input logic              release_valid,

    // Payload
    input logic [PAYLOAD_BUFFERS-1:0] free,
    input logic                       claim_valid,
    input logic [       BUF_ID_W-1:0] claim_buffer,
    input logic                       beat_valid,
    input logic                       beat_ready,
    input logic [     AXI_DATA_W-1:0] beat_data,
    input logic                       beat_last,
    input logic [       BUF_ID_W-1:0] beat_buffer,

    // Events
    input logic   event_valid,
    input logic   event_ready,
    input event_t event_word
);

  // Sequencer states, as in wr_vit
  localparam logic [STATE_W-1:0] SQ_IDLE = 3'd0;
  localparam logic [STATE_W-1:0] SQ_CLAIM = 3'd4;
  localparam logic [STATE_W-1:0] SQ_PAYLOAD = 3'd5;
  localparam logic [STATE_W-1:0] SQ_REPORT = 3'd6;

  localparam int unsigned FRAME_BUDGET_CYCLES = 8000;
  localparam int unsigned SOFT_WORDS = SOFT_BUFFER_SYMBOLS / 8;
  localparam int unsigned FRAME_OVERHEAD_STEPS = HEADER_BITS + CRC_BITS + TAIL_BITS;
  localparam int unsigned BYTE_INDEX_W = 3;

  int unsigned                job_cycles;
  logic                       claimed;
  logic        [BUF_ID_W-1:0] claimed_last;

  // Clock the engine while a job waits or runs, and always in reset
  a_gate_in_reset :
  assert property (@(posedge clk) !rst_n |-> gate_enable)
  else $error("%m: engine clock gated in reset");

  a_gate_with_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      (header_waiting || frame_waiting || engine_busy) |-> gate_enable)
  else $error("%m: engine clock gated with a job queued or running");

  a_gate_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(header_waiting || frame_waiting || engine_busy) |-> !gate_enable)
  else $error("%m: engine clock running with no job");

  // Accept no job in reset
  a_no_job_in_reset :
  assert property (@(posedge clk) !rst_n |-> !job_ready)
  else $error("%m: job accepted in reset");

  // Take only jobs the soft buffer and survivor memory can hold
  a_job_steps :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready |->
      (job_in_is_frame
       ? ((job_in_steps >= STEP_W'(FRAME_OVERHEAD_STEPS + 8 * MIN_PAYLOAD_BYTES))
          && (job_in_steps <= STEP_W'(FRAME_OVERHEAD_STEPS + 8 * MAX_PAYLOAD_BYTES))
          && (job_in_steps[BYTE_INDEX_W-1:0] == BYTE_INDEX_W'(FRAME_OVERHEAD_STEPS)))
       : (job_in_steps == STEP_W'(HEADER_STEPS))))
  else $error("%m: job with %0d steps", job_in_steps);

  // Keep one soft read in flight, inside the buffer
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |=> !rd_en [* 2])
  else $error("%m: soft reads closer than three cycles");

  a_read_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_word < 9'(SOFT_WORDS))
  else $error("%m: soft read past the buffer");

  // Prefetch a word before its first step
  a_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) !acs_underrun)
  else $error("%m: soft word not ready for its step");

  // Release only frame buffers
  a_release_frame :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> job_is_frame)
  else $error("%m: release for a header job");

  // Claim a free buffer, then send beats to it until the event
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim_valid |-> free[claim_buffer])
  else $error("%m: claimed busy buffer %0d", claim_buffer);

  a_beats_in_payload :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> state == SQ_PAYLOAD)
  else $error("%m: beat outside the payload phase");

  always_ff @(posedge clk) begin
    if (!rst_n || (state == SQ_IDLE)) begin
      claimed <= 1'b0;
    end else if (claim_valid) begin
      claimed      <= 1'b1;
      claimed_last <= claim_buffer;
    end
  end

  a_beat_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> claimed && (beat_buffer == claimed_last))
  else $error("%m: beat to a buffer that was not claimed");

  // Report only decoder events, one per job
  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid |-> (event_word.code inside {EV_HEADER, EV_DECODE_DONE}))
  else $error("%m: event code %0d", event_word.code);

  a_event_in_report :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid == (state == SQ_REPORT))
  else $error("%m: event outside the report phase");

  // Count a job's own cycles, leaving out waits on wr_dma and wr_ctx
  always_ff @(posedge clk) begin
    if (!rst_n || (state == SQ_IDLE)) begin
      job_cycles <= 0;
    end else if (!((state == SQ_CLAIM) && (free == '0))
                 && !(beat_valid && !beat_ready)
                 && !(state == SQ_REPORT)) begin
      job_cycles <= job_cycles + 1;
    end
  end

  a_frame_budget :
  assert property (@(posedge clk) disable iff (!rst_n) job_cycles <= FRAME_BUDGET_CYCLES)
  else $error("%m: job over %0d cycles", FRAME_BUDGET_CYCLES);

  // Handshakes
  wr_handshake_checker #(
      .WIDTH($bits(event_t))
  ) u_event_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(event_valid),
      .ready(event_ready),
      .data (event_word)
  );

  wr_handshake_checker #(
      .WIDTH(AXI_DATA_W + 1)
  ) u_beat_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(beat_valid),
      .ready(beat_ready),
      .data ({beat_last, beat_data})
  );

  // Cover points
  c_header_job :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_valid && event_ready && (event_word.code == EV_HEADER));

  c_crc_good :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_valid && event_ready && (event_word.code == EV_DECODE_DONE) && event_word.aux[0]);

  c_crc_bad :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_valid && event_ready && (event_word.code == EV_DECODE_DONE) && !event_word.aux[0]);

  c_stale_drop :
  cover property (@(posedge clk) disable iff (!rst_n) release_valid && (state == SQ_IDLE));

  c_buffer_wait :
  cover property (@(posedge clk) disable iff (!rst_n) (state == SQ_CLAIM) && (free == '0));

  c_both_queues :
  cover property (@(posedge clk) disable iff (!rst_n) header_waiting && frame_waiting);

endmodule

// Frame sync invariants

module wr_fsync_checker
  import wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Queues
    input logic event_push,
    input logic event_room,
    input logic write_push,
    input logic write_room,
    input logic job_push,
    input logic job_room,

    // Correlator
    input logic                    decide_complete,
    input logic                    decide_store,
    input logic [            11:0] corr_count,
    input logic [NUM_CHANNELS-1:0] owner,
    input logic [   CHANNEL_W-1:0] corr_channel,
    input logic                    write_blocked,

    // Jobs and buffer reads
    input logic           job_valid,
    input logic           job_ready,
    input vit_job_t       job,
    input logic           rd_en,
    input logic     [8:0] rd_word,
    input logic           rd_valid,

    // Events
    input logic   event_valid,
    input logic   event_ready,
    input event_t event_word
);

  localparam int unsigned SOFT_WORDS = SOFT_BUFFER_SYMBOLS / 8;

  // Lose nothing: symbols have no backpressure, so every queue must have room
  a_event_room :
  assert property (@(posedge clk) disable iff (!rst_n) event_push |-> event_room)
  else $error("%m: event queue full, event lost");

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_push |-> write_room)
  else $error("%m: write queue full, symbol lost");

  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_room)
  else $error("%m: job queue full, job lost");

  // Store inside the buffer
  a_store_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_store |-> (corr_count != '0) && (corr_count <= 12'(SOFT_BUFFER_SYMBOLS)))
  else $error("%m: coded symbol %0d outside the buffer", corr_count);

  // Set the owner bit only on a released buffer
  a_owner_free :
  assert property (@(posedge clk) disable iff (!rst_n) decide_complete |-> !owner[corr_channel])
  else $error("%m: frame completed on an owned buffer");

  // Return every read after exactly SOFT_READ_LATENCY cycles
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) |-> rd_valid == $past(
      rd_en, SOFT_READ_LATENCY
  ))
  else $error("%m: read not returned after %0d cycles", SOFT_READ_LATENCY);

  a_read_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_word < 9'(SOFT_WORDS))
  else $error("%m: read past the buffer");

  // Post header jobs of 64 steps and frame jobs of the frame's length
  a_job_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> (job.is_frame || (job.steps == STEP_W'(HEADER_STEPS))))
  else $error("%m: header job of %0d steps", job.steps);

  // Report only frame sync events
  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid |-> (event_word.code inside {EV_SYNC, EV_NO_SYNC, EV_BUSY, EV_FRAME_COMPLETE}))
  else $error("%m: event code %0d", event_word.code);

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
      .WIDTH($bits(vit_job_t))
  ) u_job_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(job_valid),
      .ready(job_ready),
      .data (job)
  );

  // Cover points
  c_sync :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_valid && event_ready && (event_word.code == EV_SYNC) && !event_word.aux[0]);

  c_inverted_sync :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_valid && event_ready && (event_word.code == EV_SYNC) && event_word.aux[0]);

  c_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_valid && event_ready && (event_word.code == EV_BUSY));

  c_no_sync :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_valid && event_ready && (event_word.code == EV_NO_SYNC));

  c_event_stall :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid && !event_ready);

  c_write_blocked :
  cover property (@(posedge clk) disable iff (!rst_n) write_blocked);

endmodule

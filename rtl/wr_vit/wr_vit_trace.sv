// Viterbi traceback into the bit buffer

module wr_vit_trace
  import wr_pkg::*;
#(
    parameter int unsigned STATE_W     = 6,
    parameter int unsigned SURVIVOR_W  = 11,
    parameter int unsigned BITS_W      = 64,
    parameter int unsigned BITS_ADDR_W = 5
) (
    input logic clk,
    input logic rst_n,

    // Job
    input  logic                   start,
    input  logic [     STEP_W-1:0] steps,
    input  logic [    STATE_W-1:0] start_state,
    input  logic                   is_frame,
    output logic                   done,
    output logic [HEADER_BITS-1:0] header,

    // Survivor reads, data one cycle later
    output logic                    survivor_en,
    output logic [  SURVIVOR_W-1:0] survivor_addr,
    input  logic [(1<<STATE_W)-1:0] survivor_rdata,

    // Bit buffer writes
    output logic                   bits_we,
    output logic [BITS_ADDR_W-1:0] bits_addr,
    output logic [     BITS_W-1:0] bits_wdata,
    output logic [     BITS_W-1:0] bits_wmask
);

  localparam int unsigned BIT_INDEX_W = $clog2(BITS_W);
  localparam int unsigned BYTE_INDEX_W = 3;
  localparam int unsigned HEADER_INDEX_W = $clog2(HEADER_BITS);
  localparam logic [HEADER_INDEX_W-1:0] HEADER_LAST = HEADER_INDEX_W'(HEADER_BITS - 1);

  typedef enum logic [2:0] {
    TR_IDLE  = 3'd0,
    TR_FIRST = 3'd1,
    TR_FILL  = 3'd2,
    TR_RUN   = 3'd3,
    TR_DONE  = 3'd4
  } trace_state_e;

  trace_state_e                    state;
  logic         [      STEP_W-1:0] step;
  logic         [      STEP_W-1:0] read_step;
  logic                            reading;
  logic         [(1<<STATE_W)-1:0] survivor_word;
  logic         [     STATE_W-1:0] path_state;
  logic                            frame_job;
  logic                            decided_bit;
  logic         [      STEP_W-1:0] payload_index;
  logic         [ BIT_INDEX_W-1:0] bit_position;

  // The info bit of a step is the top bit of the state it leads to
  assign decided_bit = path_state[STATE_W-1];
  assign payload_index = step - STEP_W'(HEADER_BITS);

  // Payload bits go byte by byte, most significant bit first within a byte
  assign bit_position = {
    payload_index[BIT_INDEX_W-1:BYTE_INDEX_W], ~payload_index[BYTE_INDEX_W-1:0]
  };

  assign survivor_en = reading && (state inside {TR_FIRST, TR_FILL, TR_RUN});
  assign survivor_addr = SURVIVOR_W'(read_step);

  // Register the bit write; the buffer is read only after the traceback
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bits_we <= 1'b0;
    end else begin
      bits_we <= (state == TR_RUN) && frame_job && (step >= STEP_W'(HEADER_BITS));
    end
  end

  always_ff @(posedge clk) begin
    bits_addr  <= BITS_ADDR_W'(payload_index >> BIT_INDEX_W);
    bits_wmask <= BITS_W'(1) << bit_position;
    bits_wdata <= BITS_W'(decided_bit) << bit_position;
  end

  // Step back one trellis step a cycle, reading one step ahead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= TR_IDLE;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        TR_IDLE: begin
          if (start) begin
            state <= TR_FIRST;
          end
        end
        TR_FIRST: begin
          state <= TR_FILL;
        end
        TR_FILL: begin
          state <= TR_RUN;
        end
        TR_RUN: begin
          if (step == '0) begin
            state <= TR_DONE;
          end
        end
        default: begin
          done  <= 1'b1;
          state <= TR_IDLE;
        end
      endcase
    end
  end

  // Register the survivor word so the macro's access time stays out of the state loop
  always_ff @(posedge clk) begin
    if ((state == TR_IDLE) && start) begin
      read_step <= steps - 1'b1;
      reading   <= 1'b1;
    end else if (survivor_en) begin
      read_step <= read_step - 1'b1;
      reading   <= (read_step != '0);
    end
    survivor_word <= survivor_rdata;
  end

  always_ff @(posedge clk) begin
    if ((state == TR_IDLE) && start) begin
      step       <= steps - 1'b1;
      path_state <= start_state;
      frame_job  <= is_frame;
    end else if (state == TR_RUN) begin
      step       <= step - 1'b1;
      path_state <= {path_state[STATE_W-2:0], survivor_word[path_state]};
      if (step < STEP_W'(HEADER_BITS)) begin
        header[HEADER_LAST-step[HEADER_INDEX_W-1:0]] <= decided_bit;
      end
    end
  end

endmodule

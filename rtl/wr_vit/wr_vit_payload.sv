// Payload streaming and CRC check

module wr_vit_payload
  import wr_pkg::*;
#(
    parameter int unsigned BITS_W      = 64,
    parameter int unsigned BITS_ADDR_W = 5
) (
    input logic clk,
    input logic rst_n,

    // Job
    input  logic                   start,
    input  logic [   LENGTH_W-1:0] length,
    input  logic [HEADER_BITS-1:0] header,
    output logic                   done,
    output logic                   crc_good,

    // Bit buffer reads, data one cycle later
    output logic                   bits_en,
    output logic [BITS_ADDR_W-1:0] bits_addr,
    input  logic [     BITS_W-1:0] bits_rdata,

    // Payload beats
    output logic              beat_valid,
    input  logic              beat_ready,
    output logic [BITS_W-1:0] beat_data,
    output logic              beat_last
);

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned BEAT_BYTES = BITS_W / BYTE_W;
  localparam int unsigned LANE_W = $clog2(BEAT_BYTES);
  localparam int unsigned INDEX_W = LENGTH_W + 1;
  localparam int unsigned CRC_BYTES = CRC_BITS / BYTE_W;
  localparam logic [CRC_BITS-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [CRC_BITS-1:0] CRC_INIT = 32'hFFFF_FFFF;

  typedef enum logic [2:0] {
    PL_IDLE    = 3'd0,
    PL_HEADER0 = 3'd1,
    PL_HEADER1 = 3'd2,
    PL_READ    = 3'd3,
    PL_BYTE    = 3'd4,
    PL_BEAT    = 3'd5,
    PL_CHECK   = 3'd6
  } payload_state_e;

  // Reflected CRC-32 over one byte, least significant bit first
  function automatic logic [CRC_BITS-1:0] crc_byte(input logic [CRC_BITS-1:0] crc,
                                                   input logic [BYTE_W-1:0] data);
    logic [CRC_BITS-1:0] value;
    value = crc ^ CRC_BITS'(data);
    for (int i = 0; i < BYTE_W; i++) begin
      value = value[0] ? ((value >> 1) ^ CRC_POLY) : (value >> 1);
    end
    return value;
  endfunction

  payload_state_e                state;
  logic           [ INDEX_W-1:0] index;
  logic           [ INDEX_W-1:0] payload_end;
  logic           [ INDEX_W-1:0] crc_end;
  logic           [CRC_BITS-1:0] crc;
  logic           [CRC_BITS-1:0] received_crc;
  logic           [  BYTE_W-1:0] current_byte;
  logic           [  LANE_W-1:0] byte_lane;
  logic                          in_payload;

  assign byte_lane    = index[LANE_W-1:0];
  assign current_byte = bits_rdata[BYTE_W*byte_lane+:BYTE_W];
  assign in_payload   = (index < payload_end);
  assign bits_en      = (state == PL_READ);
  assign bits_addr    = BITS_ADDR_W'(index >> LANE_W);
  assign beat_valid   = (state == PL_BEAT);

  // Walk the payload and the received CRC a byte a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PL_IDLE;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        PL_IDLE: begin
          if (start) begin
            state <= PL_HEADER0;
          end
        end
        PL_HEADER0: begin
          state <= PL_HEADER1;
        end
        PL_HEADER1: begin
          state <= PL_READ;
        end
        PL_READ: begin
          state <= PL_BYTE;
        end
        PL_BYTE: begin
          if (in_payload) begin
            if ((index == payload_end - 1'b1) || (byte_lane == LANE_W'(BEAT_BYTES - 1))) begin
              state <= PL_BEAT;
            end
          end else if (index == crc_end - 1'b1) begin
            state <= PL_CHECK;
          end else if (byte_lane == LANE_W'(BEAT_BYTES - 1)) begin
            state <= PL_READ;
          end
        end
        PL_BEAT: begin
          if (beat_ready) begin
            state <= (byte_lane == '0) ? PL_READ : PL_BYTE;
          end
        end
        PL_CHECK: begin
          done  <= 1'b1;
          state <= PL_IDLE;
        end
        default: begin
          state <= PL_IDLE;
        end
      endcase
    end
  end

  // Byte index, CRC and beat assembly
  always_ff @(posedge clk) begin
    case (state)
      PL_IDLE: begin
        if (start) begin
          payload_end <= INDEX_W'(length);
          crc_end     <= INDEX_W'(length) + INDEX_W'(CRC_BYTES);
          crc         <= CRC_INIT;
          beat_data   <= '0;
          beat_last   <= 1'b0;
        end
      end
      PL_HEADER0: begin
        crc <= crc_byte(crc, header[HEADER_BITS-1-:BYTE_W]);
      end
      PL_HEADER1: begin
        crc   <= crc_byte(crc, header[BYTE_W-1:0]);
        index <= '0;
      end
      PL_BYTE: begin
        index <= index + 1'b1;
        if (in_payload) begin
          crc                                 <= crc_byte(crc, current_byte);
          beat_data[BYTE_W*byte_lane+:BYTE_W] <= current_byte;
          beat_last                           <= (index == payload_end - 1'b1);
        end else begin
          received_crc <= {received_crc[CRC_BITS-BYTE_W-1:0], current_byte};
        end
      end
      PL_BEAT: begin
        if (beat_ready) begin
          beat_data <= '0;
        end
      end
      PL_CHECK: begin
        crc_good <= (~crc == received_crc);
      end
      default: begin
      end
    endcase
  end

endmodule

// Decoded payload from wr_vit into the wr_dma payload buffers

interface wr_payload_if;
  import wr_pkg::*;

  // Buffers free to claim
  logic [PAYLOAD_BUFFERS-1:0] free;

  // Claim a buffer
  logic                claim_valid;
  logic [BUF_ID_W-1:0] claim_buffer;

  // Payload beats, little-endian bytes
  logic                  beat_valid;
  logic                  beat_ready;
  logic [BUF_ID_W-1:0]   beat_buffer;
  logic [AXI_DATA_W-1:0] beat_data;
  logic                  beat_last;

  modport vit(input free, output claim_valid, output claim_buffer, output beat_valid,
              input beat_ready, output beat_buffer, output beat_data, output beat_last);
  modport dma(output free, input claim_valid, input claim_buffer, input beat_valid,
              output beat_ready, input beat_buffer, input beat_data, input beat_last);
endinterface

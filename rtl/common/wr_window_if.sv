// Window requests and search ring reads between wr_acqbuf and wr_fft

interface wr_window_if;
  import wr_pkg::*;

  // Window request
  logic        req_valid;
  logic        req_ready;
  window_req_t req;

  // Table entry clear on ring restart
  logic                 clear_valid;
  logic [CHANNEL_W-1:0] clear_channel;

  // Ring read, data RING_READ_LATENCY cycles after rd_en
  logic                   rd_en;
  logic [CHANNEL_W-1:0]   rd_channel;
  logic [RING_ADDR_W-1:0] rd_word;
  logic                   rd_valid;
  logic [31:0]            rd_data;
  logic [31:0]            rd_data_lane1;

  modport acqbuf(output req_valid, output req, input req_ready, output clear_valid,
                 output clear_channel, input rd_en, input rd_channel, input rd_word,
                 output rd_valid, output rd_data, output rd_data_lane1);
  modport fft(input req_valid, input req, output req_ready, input clear_valid, input clear_channel,
              output rd_en, output rd_channel, output rd_word, input rd_valid, input rd_data,
              input rd_data_lane1);
endinterface

// Slot result broadcast from wr_ddc to the search and demodulation lanes

interface wr_tap_if;
  import wr_pkg::*;

  logic                    valid;
  token_t                  token;
  logic [STAMP_W-1:0]      stamp;
  logic [GAIN_W-1:0]       gain;
  logic                    search_valid;
  logic signed [TAP_W-1:0] search_i;
  logic signed [TAP_W-1:0] search_q;
  logic                    track_valid;
  logic signed [TAP_W-1:0] track_i;
  logic signed [TAP_W-1:0] track_q;

  modport source(output valid, output token, output stamp, output gain, output search_valid,
                 output search_i, output search_q, output track_valid, output track_i,
                 output track_q);
  modport sink(input valid, input token, input stamp, input gain, input search_valid,
               input search_i, input search_q, input track_valid, input track_i, input track_q);
endinterface

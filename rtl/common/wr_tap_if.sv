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

  // Second lane, antenna B of a combined channel
  logic                    lane1_valid;
  logic [GAIN_W-1:0]       lane1_gain;
  logic signed [TAP_W-1:0] lane1_search_i;
  logic signed [TAP_W-1:0] lane1_search_q;
  logic signed [TAP_W-1:0] lane1_track_i;
  logic signed [TAP_W-1:0] lane1_track_q;

  modport source(output valid, output token, output stamp, output gain, output search_valid,
                 output search_i, output search_q, output track_valid, output track_i,
                 output track_q, output lane1_valid, output lane1_gain, output lane1_search_i,
                 output lane1_search_q, output lane1_track_i, output lane1_track_q);
  modport sink(input valid, input token, input stamp, input gain, input search_valid,
               input search_i, input search_q, input track_valid, input track_i, input track_q,
               input lane1_valid, input lane1_gain, input lane1_search_i, input lane1_search_q,
               input lane1_track_i, input lane1_track_q);
endinterface

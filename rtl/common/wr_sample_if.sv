// Sample stream from wr_ingress to wr_chan

interface wr_sample_if;
  import wr_pkg::*;

  logic                       valid;
  logic                       ready;
  logic signed [SAMPLE_W-1:0] i;
  logic signed [SAMPLE_W-1:0] q;
  logic                       frame_end;
  logic [STAMP_W-1:0]         stamp;
  logic [GAIN_W-1:0]          gain;

  modport source(output valid, output i, output q, output frame_end, output stamp, output gain,
                 input ready);
  modport sink(input valid, input i, input q, input frame_end, input stamp, input gain,
               output ready);
  modport monitor(input valid, input ready, input i, input q, input frame_end, input stamp,
                  input gain);
endinterface

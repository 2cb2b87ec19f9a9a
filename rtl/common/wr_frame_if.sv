// Channelizer frame announcement and output buffer read port

interface wr_frame_if;
  import wr_pkg::*;

  // Frame done, one pulse per channelizer frame
  logic               done;
  logic               bank;
  logic [FRAME_W-1:0] frame;
  logic [STAMP_W-1:0] stamp;
  logic [GAIN_W-1:0]  gain;

  // Output buffer read, data one cycle after rd_en
  logic                            rd_en;
  logic                            rd_bank;
  logic [CHANNEL_W-1:0]            rd_channel;
  logic signed [CHAN_SAMPLE_W-1:0] rd_i;
  logic signed [CHAN_SAMPLE_W-1:0] rd_q;

  modport chan(output done, output bank, output frame, output stamp, output gain, input rd_en,
               input rd_bank, input rd_channel, output rd_i, output rd_q);
  modport ddc(input done, input bank, input frame, input stamp, input gain, output rd_en,
              output rd_bank, output rd_channel, input rd_i, input rd_q);
  modport sched(input done, input bank, input frame, input stamp);
endinterface

// Channelizer frame announcement and output buffer read port

interface wr_frame_if;
  import wr_pkg::*;

  // Frame done, one pulse per channelizer frame
  logic               done;
  logic               bank;
  logic [FRAME_W-1:0] frame;
  logic [STAMP_W-1:0] stamp;
  logic [GAIN_W-1:0]  gain;
  logic [GAIN_W-1:0]  gain_b;
  logic               b_present;

  // Output buffer read, data one cycle after rd_en
  logic                            rd_en;
  logic                            rd_bank;
  logic [CHANNEL_W-1:0]            rd_channel;
  logic signed [CHAN_SAMPLE_W-1:0] rd_i;
  logic signed [CHAN_SAMPLE_W-1:0] rd_q;
  logic signed [CHAN_SAMPLE_W-1:0] rd_i_b;
  logic signed [CHAN_SAMPLE_W-1:0] rd_q_b;

  modport chan(output done, output bank, output frame, output stamp, output gain, output gain_b,
               output b_present, input rd_en, input rd_bank, input rd_channel, output rd_i,
               output rd_q, output rd_i_b, output rd_q_b);
  modport ddc(input done, input bank, input frame, input stamp, input gain, input gain_b,
              input b_present, output rd_en, output rd_bank, output rd_channel, input rd_i,
              input rd_q, input rd_i_b, input rd_q_b);
  modport sched(input done, input bank, input frame, input stamp);
endinterface

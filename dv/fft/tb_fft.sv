// Testbench top of wr_fft

module tb_fft
  import wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Window requests
    input  logic                   req_valid,
    output logic                   req_ready,
    input  logic [  CHANNEL_W-1:0] req_channel,
    input  logic [    EPOCH_W-1:0] req_epoch,
    input  logic [ FFT_LOG2_W-1:0] req_log2_points,
    input  logic [RING_ADDR_W-1:0] req_end_word,
    input  logic [            2:0] req_scale_first,
    input  logic [            2:0] req_scale_second,
    input  logic [    FRAME_W-1:0] req_end_frame,
    input  logic [    STAMP_W-1:0] req_end_stamp,
    input  logic [            9:0] req_search_range,
    input  logic [           15:0] req_threshold,
    input  logic                   req_combined,
    input  logic                   req_lane1_present,
    input  logic [            2:0] req_lane1_scale_first,
    input  logic [            2:0] req_lane1_scale_second,
    input  logic                   req_aid_active,
    input  logic [      NCO_W-1:0] req_aid_frequency,
    input  logic [AID_RANGE_W-1:0] req_aid_range,
    input  logic [           15:0] req_aid_threshold,
    input  logic                   clear_valid,
    input  logic [  CHANNEL_W-1:0] clear_channel,

    // Ring reads, answered by the harness
    output logic                   rd_en,
    output logic [  CHANNEL_W-1:0] rd_channel,
    output logic [RING_ADDR_W-1:0] rd_word,
    input  logic                   rd_valid,
    input  logic [           31:0] rd_data,
    input  logic [           31:0] rd_data_lane1,

    // Detection results
    output logic                 det_valid,
    input  logic                 det_ready,
    output logic [CHANNEL_W-1:0] det_channel,
    output logic [  EPOCH_W-1:0] det_epoch,
    output logic                 det_hit,
    output logic [    NCO_W-1:0] det_nco_word,
    output logic [   PEAK_W-1:0] det_peak,
    output logic [   PEAK_W-1:0] det_floor_level,
    output logic [    EXP_W-1:0] det_exponent,
    output logic [  FRAME_W-1:0] det_window_frame,
    output logic [  STAMP_W-1:0] det_window_stamp,
    output logic [    LANES-1:0] det_lane_weighted,
    output logic [          9:0] det_lane_shift,
    output logic                 det_aided,
    output logic                 missed_window,

    // Observation of the post pass and the clock gate
    output logic                 bin_valid,
    output logic [         10:0] bin_index,
    output logic [         15:0] bin_re,
    output logic [         15:0] bin_im,
    output logic [    EXP_W-1:0] bin_exponent,
    output logic [         15:0] bin_re_lane1,
    output logic [         15:0] bin_im_lane1,
    output logic [    EXP_W-1:0] bin_exponent_lane1,
    output logic [CHANNEL_W-1:0] bin_channel,
    output logic                 gate_enable,
    output logic                 job_start
);

  wr_window_if windows ();
  wr_detect_if detections ();

  assign windows.req_valid              = req_valid;
  assign req_ready                      = windows.req_ready;
  assign windows.req.channel            = req_channel;
  assign windows.req.epoch              = req_epoch;
  assign windows.req.log2_points        = req_log2_points;
  assign windows.req.end_word           = req_end_word;
  assign windows.req.scale_first        = req_scale_first;
  assign windows.req.scale_second       = req_scale_second;
  assign windows.req.end_frame          = req_end_frame;
  assign windows.req.end_stamp          = req_end_stamp;
  assign windows.req.search_range       = req_search_range;
  assign windows.req.threshold          = req_threshold;
  assign windows.req.combined           = req_combined;
  assign windows.req.lane1_present      = req_lane1_present;
  assign windows.req.lane1_scale_first  = req_lane1_scale_first;
  assign windows.req.lane1_scale_second = req_lane1_scale_second;
  assign windows.req.aid_active         = req_aid_active;
  assign windows.req.aid_frequency      = req_aid_frequency;
  assign windows.req.aid_range          = req_aid_range;
  assign windows.req.aid_threshold      = req_aid_threshold;
  assign windows.clear_valid            = clear_valid;
  assign windows.clear_channel          = clear_channel;
  assign rd_en                          = windows.rd_en;
  assign rd_channel                     = windows.rd_channel;
  assign rd_word                        = windows.rd_word;
  assign windows.rd_valid               = rd_valid;
  assign windows.rd_data                = rd_data;
  assign windows.rd_data_lane1          = rd_data_lane1;

  assign det_valid                      = detections.valid;
  assign detections.ready               = det_ready;
  assign det_channel                    = detections.result.channel;
  assign det_epoch                      = detections.result.epoch;
  assign det_hit                        = detections.result.hit;
  assign det_nco_word                   = detections.result.nco_word;
  assign det_peak                       = detections.result.peak;
  assign det_floor_level                = detections.result.floor_level;
  assign det_exponent                   = detections.result.exponent;
  assign det_window_frame               = detections.result.window_frame;
  assign det_window_stamp               = detections.result.window_stamp;
  assign det_lane_weighted              = detections.result.lane_weighted;
  assign det_lane_shift                 = detections.result.lane_shift;
  assign det_aided                      = detections.result.aided;

  wr_fft u_fft (
      .clk          (clk),
      .rst_n        (rst_n),
      .windows      (windows),
      .detections   (detections),
      .missed_window(missed_window)
  );

  // Bins as the last post pass reads them, two cycles after their read
  assign bin_valid          = u_fft.u_engine.post_valid[1] &&
                              (u_fft.u_engine.phase == u_fft.u_engine.PH_POST);
  assign bin_index = u_fft.u_engine.post_bin[1];
  assign bin_re = u_fft.u_engine.g_lane[0].u_lane.post_value.re;
  assign bin_im = u_fft.u_engine.g_lane[0].u_lane.post_value.im;
  assign bin_exponent = u_fft.u_engine.exponent[0];
  assign bin_re_lane1 = u_fft.u_engine.g_lane[1].u_lane.post_value.re;
  assign bin_im_lane1 = u_fft.u_engine.g_lane[1].u_lane.post_value.im;
  assign bin_exponent_lane1 = u_fft.u_engine.exponent[1];
  assign bin_channel = u_fft.u_engine.current.channel;
  assign gate_enable = u_fft.gate_enable;
  assign job_start = u_fft.u_table.job_valid;

endmodule

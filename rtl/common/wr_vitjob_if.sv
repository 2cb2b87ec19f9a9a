// Decoder jobs and soft-symbol buffer reads between wr_fsync and wr_vit

interface wr_vitjob_if;
  import wr_pkg::*;

  // Job request
  logic     job_valid;
  logic     job_ready;
  vit_job_t job;

  // Soft buffer read, eight symbols a word, data SOFT_READ_LATENCY cycles after rd_en
  logic                 rd_en;
  logic [CHANNEL_W-1:0] rd_channel;
  logic [8:0]           rd_word;
  logic                 rd_valid;
  logic [31:0]          rd_data;

  // Buffer release at the end of a frame job
  logic                 release_valid;
  logic [CHANNEL_W-1:0] release_channel;

  modport fsync(output job_valid, output job, input job_ready, input rd_en, input rd_channel,
                input rd_word, output rd_valid, output rd_data, input release_valid,
                input release_channel);
  modport vit(input job_valid, input job, output job_ready, output rd_en, output rd_channel,
              output rd_word, input rd_valid, input rd_data, output release_valid,
              output release_channel);
endinterface

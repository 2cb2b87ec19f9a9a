// Record headers and payload commits from wr_ctx to wr_dma

interface wr_record_if;
  import wr_pkg::*;

  logic        valid;
  logic        ready;
  record_req_t record;

  modport source(output valid, output record, input ready);
  modport sink(input valid, input record, output ready);
  modport monitor(input valid, input ready, input record);
endinterface

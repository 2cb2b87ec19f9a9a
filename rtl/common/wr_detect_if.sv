// Detection results from wr_fft to wr_ctx

interface wr_detect_if;
  import wr_pkg::*;

  logic       valid;
  logic       ready;
  detection_t result;

  modport source(output valid, output result, input ready);
  modport sink(input valid, input result, output ready);
  modport monitor(input valid, input ready, input result);
endinterface

// Lane and decoder events into wr_ctx

interface wr_event_if;
  import wr_pkg::*;

  logic   valid;
  logic   ready;
  event_t event_word;

  modport source(output valid, output event_word, input ready);
  modport sink(input valid, input event_word, output ready);
  modport monitor(input valid, input ready, input event_word);
endinterface

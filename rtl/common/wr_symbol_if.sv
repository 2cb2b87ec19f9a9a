// Soft symbols from wr_trk to wr_fsync

interface wr_symbol_if;
  import wr_pkg::*;

  logic    valid;
  symbol_t symbol;

  modport source(output valid, output symbol);
  modport sink(input valid, input symbol);
endinterface

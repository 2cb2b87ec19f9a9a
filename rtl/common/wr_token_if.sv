// Slot token from the wr_ctx scheduler to wr_ddc

interface wr_token_if;
  import wr_pkg::*;

  logic   valid;
  logic   ready;
  token_t token;

  modport source(output valid, output token, input ready);
  modport sink(input valid, input token, output ready);
  modport monitor(input valid, input ready, input token);
endinterface

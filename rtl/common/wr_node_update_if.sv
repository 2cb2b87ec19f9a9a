// Node memory updates from wr_ctx to wr_node

interface wr_node_update_if;
  import wr_pkg::*;

  logic         valid;
  logic         ready;
  node_update_t update;

  modport source(output valid, output update, input ready);
  modport sink(input valid, input update, output ready);
  modport monitor(input valid, input ready, input update);
endinterface

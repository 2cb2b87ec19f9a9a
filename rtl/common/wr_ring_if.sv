// Ring settings and state between wr_regs and wr_dma

interface wr_ring_if #(
    parameter int unsigned RINGS = wr_pkg::NUM_RINGS
);
  import wr_pkg::*;

  ring_cfg_t    [RINGS-1:0] cfg;
  logic         [RINGS-1:0] apply;
  logic         [RINGS-1:0] restart;
  ring_status_t [RINGS-1:0] status;

  modport regs(output cfg, output apply, output restart, input status);
  modport dma(input cfg, input apply, input restart, output status);
endinterface

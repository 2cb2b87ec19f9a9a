// Node memory settings and host accesses from wr_regs to wr_node

interface wr_node_host_if;
  import wr_pkg::*;

  // Global settings
  logic                   update_enable;
  logic                   clear;
  logic [MAX_AGE_W-1:0]   max_age;
  logic [NODE_TIME_W-1:0] now_time;

  // One access, held until done
  logic                   request;
  node_access_e           kind;
  logic [NODE_W-1:0]      node;
  node_entry_t            write_entry;
  logic                   done;
  node_entry_t            read_entry;
  logic                   read_fresh;

  modport regs(output update_enable, output clear, output max_age, output now_time,
               output request, output kind, output node, output write_entry,
               input done, input read_entry, input read_fresh);
  modport memory(input update_enable, input clear, input max_age, input now_time,
                 input request, input kind, input node, input write_entry,
                 output done, output read_entry, output read_fresh);
  modport monitor(input update_enable, input clear, input max_age, input now_time,
                  input request, input kind, input node, input write_entry,
                  input done, input read_entry, input read_fresh);
endinterface

// Checker bind for wr_node

bind wr_node wr_node_checker u_node_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .update_valid  (updates.valid),
    .update_ready  (updates.ready),
    .update        (updates.update),
    .update_enable (host.update_enable),
    .clear         (host.clear),
    .max_age       (host.max_age),
    .request       (host.request),
    .kind          (host.kind),
    .done          (host.done),
    .read_entry    (host.read_entry),
    .read_fresh    (host.read_fresh),
    .host_grant    (host_grant),
    .update_grant  (update_grant),
    .ram_enable    (ram_enable),
    .ram_write     (ram_write),
    .ram_address   (ram_address),
    .ram_write_word(ram_write_word),
    .entry_valid   (entry_valid),
    .age           (age)
);

// Register block checker bind

bind wr_regs wr_regs_checker u_regs_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .psel              (psel),
    .penable           (penable),
    .pready            (pready),
    .pslverr           (pslverr),
    .status_req        (host.status_req),
    .status_valid      (host.status_valid),
    .irq_events        (irq_events),
    .b_lost            (b_lost),
    .b_lost_enabled    (irq_enable[IRQ_B_LOST]),
    .overflow_event_b  (overflow_event_b),
    .b_overflow_enabled(irq_enable[IRQ_B_OVERFLOW]),
    .power_log2        (global_cfg.power_log2),
    .node_request      (node_memory.request),
    .node_done         (node_memory.done),
    .load_locked       (load_locked),
    .commit_valid      (host.commit_valid),
    .commit_ready      (host.commit_ready),
    .commit_wait       (commit_wait)
);

// Shipped build with every checker and bind
-F wr_top.f
-F common_sim.f

// Unit checkers
wr_ingress/wr_ingress_checker.sv
wr_ingress/wr_ingress_bind.sv
wr_ingress/wr_ingress_b_checker.sv
wr_ingress/wr_ingress_b_bind.sv
wr_chan/wr_chan_checker.sv
wr_chan/wr_chan_bind.sv
wr_chan/wr_chan_due_props.sv
wr_chan/wr_chan_due_props_bind.sv
wr_ddc/wr_ddc_checker.sv
wr_ddc/wr_ddc_bind.sv
wr_acqbuf/wr_acqbuf_checker.sv
wr_acqbuf/wr_acqbuf_bind.sv
wr_fft/wr_fft_checker.sv
wr_fft/wr_fft_bind.sv
wr_tsrch/wr_tsrch_checker.sv
wr_tsrch/wr_tsrch_bind.sv
wr_trk/wr_trk_checker.sv
wr_trk/wr_trk_bind.sv
wr_fsync/wr_fsync_checker.sv
wr_fsync/wr_fsync_bind.sv
wr_vit/wr_vit_checker.sv
wr_vit/wr_vit_bind.sv
-F wr_ctx/wr_ctx_sim.f
wr_dma/wr_dma_checker.sv
wr_dma/wr_dma_bind.sv
wr_regs/wr_regs_checker.sv
wr_regs/wr_regs_bind.sv
wr_node/wr_node_checker.sv
wr_node/wr_node_bind.sv

// Top-level checkers
top/wr_top_bind.sv

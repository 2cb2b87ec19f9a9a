// Shipped build of wr_top
-F common.f

// Front end
-F wr_ingress/wr_ingress.f
-F wr_chan/wr_chan.f
-F wr_ddc/wr_ddc.f

// Search
-F wr_acqbuf/wr_acqbuf.f
-F wr_fft/wr_fft.f

// Demodulation lane
-F wr_tsrch/wr_tsrch.f
-F wr_trk/wr_trk.f
-F wr_fsync/wr_fsync.f

// Decode
-F wr_vit/wr_vit.f

// Control, records and registers
-F wr_ctx/wr_ctx.f
wr_dma/wr_dma_writer.sv
wr_dma/wr_dma.sv
-F wr_regs/wr_regs.f
-F wr_node/wr_node.f

// Top level
top/wr_top.sv

// Layout build of wr_dma
-F ../../rtl/common.f
../../rtl/wr_dma/wr_dma_writer.sv
../../rtl/wr_dma/wr_dma.sv

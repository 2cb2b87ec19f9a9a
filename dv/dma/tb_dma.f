-F ../../rtl/common.f
-F ../../rtl/common_sim.f
../../rtl/wr_dma/wr_dma.sv
../../rtl/wr_dma/wr_dma_writer.sv
../../rtl/wr_dma/wr_dma_checker.sv
../../rtl/wr_dma/wr_dma_bind.sv
tb_dma.sv
../../rtl/wr_dma/wr_dma_props.sv ../../rtl/wr_dma/wr_dma_props_bind.sv

# Record writer proof: RINGS = 2, STAGE_DEPTH = 2, payloads of one or two beats.
# prove: unbounded, by k-induction of depth 12 (a base case of 12 cycles from reset and an
#        induction step over 12 cycles).
# cover: every cover point reached within 40 cycles of reset.
# Run from the repository root.

[tasks]
prove
cover

[options]
prove:
mode prove
depth 12
timeout 900
--
cover:
mode cover
depth 40
timeout 900
--

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top wr_dma_formal wr_pkg.sv wr_record_if.sv wr_payload_if.sv wr_ring_if.sv wr_fifo.sv wr_ram_2p_free.sv wr_dma.sv wr_dma_writer.sv wr_dma_props.sv wr_dma_props_bind.sv wr_dma_formal.sv
prep -top wr_dma_formal
memory_map
opt -fast

[files]
rtl/common/wr_pkg.sv
rtl/common/wr_record_if.sv
rtl/common/wr_payload_if.sv
rtl/common/wr_ring_if.sv
rtl/common/wr_fifo.sv
formal/dma/wr_ram_2p_free.sv
rtl/wr_dma/wr_dma.sv
rtl/wr_dma/wr_dma_writer.sv
rtl/wr_dma/wr_dma_props.sv
rtl/wr_dma/wr_dma_props_bind.sv
formal/dma/wr_dma_formal.sv

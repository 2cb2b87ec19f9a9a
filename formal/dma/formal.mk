# Record writer proofs

FORMAL += dma

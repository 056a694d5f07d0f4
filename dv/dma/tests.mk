# The DMA alone: saturating clients against a memory with long and short random latency and
# responses in any ID order
TESTS += dma/dma_outstanding
dma_outstanding_BENCH := mz_dma
dma_outstanding_ARGS := dv/model/mz_model.c dv/model/mz_dpi.c

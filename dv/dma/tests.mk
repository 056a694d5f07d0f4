# DMA alone
TESTS += dma/dma_outstanding
dma_outstanding_BENCH := mz_dma
dma_outstanding_ARGS := dv/model/mz_model.c dv/model/mz_dpi.c

# DMA alone
TESTS += dma/dma_outstanding
dma_outstanding_BENCH := mz_dma
dma_outstanding_ARGS := dv/model/mz_model.c dv/model/mz_dpi.c

# Two clients on one write ID, one request split at 4 KB with its first burst refused
TESTS += dma/dma_split_error
dma_split_error_BENCH := mz_dma
dma_split_error_ARGS := dv/model/mz_model.c dv/model/mz_dpi.c +SPLIT_ERROR

rtl/dma/mrm_dma_fetch.v
rtl/dma/mrm_dma_burst.v
rtl/dma/mrm_dma.v

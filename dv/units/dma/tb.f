rtl/dma/mrm_dma_fetch.v
rtl/dma/mrm_dma_burst.v
rtl/dma/mrm_dma.v
dv/units/dma/mrm_dma_tb_pkg.sv
dv/units/dma/mrm_dma_axi_mem.sv
dv/units/dma/mrm_dma_src_stub.sv
dv/units/dma/mrm_dma_scoreboard.sv
dv/units/dma/mrm_dma_tb.sv

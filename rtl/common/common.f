rtl/common/mrm_rst_sync.v
rtl/common/mrm_ram_poison.v
rtl/common/mrm_ram_tiles.v
rtl/common/mrm_ram_sp.v
rtl/common/mrm_ram_1r1w.v
rtl/common/mrm_fifo.v

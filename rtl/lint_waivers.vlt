`verilator_config

// Padding bits of the last macro column are written as zero and never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mrm_ram_*.v" -match "*'padded_rd_data'*"

// Only the macro path of the two-port RAM has a write stage to reset
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mrm_ram_1r1w.v" -match "*'rst_n'*"

// Shared include files: every module includes the whole set and uses a subset
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'MRM_*"
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'STS_*"

// Unit outputs that the inline build does not consume: the bound job level,
// the span-done level, the scheduler's checked count (the checker reports N)
// and the checker base; they are observed by the bound checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/mrm_inline.v" -match "*'seq_bound'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/mrm_inline.v" -match "*'ing_span_done'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/mrm_inline.v" -match "*'sch_n_checked'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/mrm_inline.v" -match "*'chk_base'*"

// DMA: credits guarantee FIFO room, which the bound checker asserts
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/mrm_dma_fetch.v" -match "*'fifo_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/mrm_dma_fetch.v" -match "*'lane_out_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/mrm_dma_burst.v" -match "*'wq_in_ready'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/dma/mrm_dma_fetch.v"
// DMA: one write ID, so responses come in order; OKAY and EXOKAY both succeed
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/mrm_dma_burst.v" -match "*'m_axi_bid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/mrm_dma_burst.v" -match "*'m_axi_bresp'*"

`verilator_config

// Padding bits of the last macro column are written as zero and never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mrm_ram_*.v" -match "*'padded_rd_data'*"

// Arrays narrower than 32 bits take only the low bits of the
// simulation-only poison word
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mrm_ram_*.v" -match "*'poison_word'*"

// Only the macro path of the two-port RAM has a write stage to reset
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mrm_ram_1r1w.v" -match "*'rst_n'*"

// Only the event buffer needs to know which reads the two-port RAM forwards
// from its write stage
lint_off -rule PINCONNECTEMPTY -file "*rtl/common/mrm_fifo.v" -match "*'forward'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/corr/mrm_corr_window.v" -match "*'forward'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/corr/mrm_corr_bank.v" -match "*'forward'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/chk/mrm_chk_window.v" -match "*'forward'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/chk/mrm_chk_delay.v" -match "*'forward'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/fp/mrm_fp.v" -match "*'forward'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/fp/mrm_fp_tpl.v" -match "*'forward'*"

// Shared include files: every module includes the whole set and uses a subset
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'MRM_*"
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'STS_*"

// Unit outputs that neither build consumes: the bound job level, the
// scheduler's checked count (the checker reports N) and the checker base; they
// are observed by the bound checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/mrm_core.v" -match "*'seq_bound'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/mrm_core_frame.v" -match "*'sch_n_checked'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/mrm_core_frame.v" -match "*'chk_base'*"

// Only the verify build holds the checker's done for the span, so the inline
// build leaves the span-done level unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/mrm_core_frame.v" -match "*'ing_span_done'*"

// The inline build has no sample stream, so the ingress stream port is tied
// off and its ready is left unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/mrm_inline.v" -match "*'ing_stream_ready'*"

// Each ingress variant reads one sample port; the other is tied off at the top
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/mrm_ingress.v" -match "*'adc_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/mrm_ingress.v" -match "*'s_axis_t*'*"

// Core outputs that the verify build does not consume, because it has no
// correlator: the filtered samples, the correlator's event stream and the
// DMA's CIR read request, which never fires because no snapshot is requested
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/mrm_verify.v" -match "*'mf_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/mrm_verify.v" -match "*'sch_c_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/mrm_verify.v" -match "*'dma_rd_*'*"
// Verify build: the fit templates are stored for the register map but never
// looked up, since there is no first-path search
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/mrm_verify.v" -match "*'lookup_*'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/mrm_verify.v" -match "*'q0_*'*"

// First path: only the span pass reads the lane amplitudes. Its credits
// guarantee room in its FIFOs, which the bound checker asserts, and TAIL
// leaves the sign bit of its 43-bit difference because the field is unsigned.
lint_off -rule PINCONNECTEMPTY -file "*rtl/fp/mrm_fp.v" -match "*'out_amp_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fp/mrm_fp_span.v" -match "*'side_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fp/mrm_fp_span.v" -match "*'beat_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fp/mrm_fp_span.v" -match "*'beats_held'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fp/mrm_fp_span.v" -match "*'lag_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fp/mrm_fp_span.v" -match "*'lag_valid_out'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fp/mrm_fp_span.v" -match "*'lags_held'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fp/mrm_fp_span.v" -match "*'tail_s12'*"

// DMA: credits guarantee FIFO room, which the bound checker asserts
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/mrm_dma_fetch.v" -match "*'fifo_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/mrm_dma_fetch.v" -match "*'lane_out_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/mrm_dma_burst.v" -match "*'wq_in_ready'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/dma/mrm_dma_fetch.v"
// DMA: one write ID, so responses come in order; OKAY and EXOKAY both succeed
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/mrm_dma_burst.v" -match "*'m_axi_bid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/mrm_dma_burst.v" -match "*'m_axi_bresp'*"

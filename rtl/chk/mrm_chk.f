+incdir+rtl/include
rtl/chk/mrm_chk_add.v
rtl/chk/mrm_chk_delay.v
rtl/chk/mrm_chk_window.v
rtl/chk/mrm_chk_lanes.v
rtl/chk/mrm_chk_coherence.v
rtl/chk/mrm_chk_blocks.v
rtl/chk/mrm_chk_early.v
rtl/chk/mrm_chk_eval.v
rtl/chk/mrm_chk_mul.v
rtl/chk/mrm_chk_dot.v
rtl/chk/mrm_chk_shift.v
rtl/chk/mrm_chk_alias_side.v
rtl/chk/mrm_chk_alias_form.v
rtl/chk/mrm_chk_alias.v
rtl/chk/mrm_chk_span_mul.v
rtl/chk/mrm_chk_span_lag.v
rtl/chk/mrm_chk_recip.v
rtl/chk/mrm_chk_jitter.v
rtl/chk/mrm_chk_span.v
rtl/chk/mrm_chk_pairs.v
rtl/chk/mrm_chk_span_path.v
rtl/chk/mrm_chk.v

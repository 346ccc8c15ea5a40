+incdir+rtl/include
rtl/chk/mrm_chk_add.v
rtl/chk/mrm_chk_mul.v
rtl/chk/mrm_chk_span_mul.v
rtl/chk/mrm_chk_span_lag.v
rtl/chk/mrm_chk_recip.v
rtl/chk/mrm_chk_jitter.v
rtl/chk/mrm_chk_span.v
dv/units/chk_span/mrm_chk_span_tb.sv

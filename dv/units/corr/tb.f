-f rtl/common/common.f
-f rtl/corr/corr.f
dv/units/corr/mrm_corr_tb.sv

-f rtl/chk/mrm_chk_pairs.f
dv/units/chk_pairs/mrm_chk_pairs_tb.sv

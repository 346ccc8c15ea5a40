-f rtl/chk/mrm_chk_alias.f
dv/units/chk_alias/mrm_chk_alias_tb.sv

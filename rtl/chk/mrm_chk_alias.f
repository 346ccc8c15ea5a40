+incdir+rtl/include
rtl/chk/mrm_chk_add.v
rtl/chk/mrm_chk_mul.v
rtl/chk/mrm_chk_dot.v
rtl/chk/mrm_chk_shift.v
rtl/chk/mrm_chk_alias_side.v
rtl/chk/mrm_chk_alias_form.v
rtl/chk/mrm_chk_alias.v

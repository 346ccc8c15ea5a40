+incdir+rtl/include
rtl/chk/mrm_chk_add.v
rtl/chk/mrm_chk_mul.v
rtl/chk/mrm_chk_dot.v

+incdir+rtl/include
rtl/chk/mrm_chk_add.v
rtl/chk/mrm_chk_mul.v

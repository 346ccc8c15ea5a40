+incdir+rtl/include
rtl/chk/mrm_chk_pairs.v

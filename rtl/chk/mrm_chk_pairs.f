+incdir+rtl/include
+incdir+rtl/chk
rtl/chk/mrm_chk_pairs.v

+incdir+rtl/stsgen
rtl/stsgen/mrm_stsgen_sbox.v
rtl/stsgen/mrm_stsgen_aes.v
rtl/stsgen/mrm_stsgen_keystore.v
rtl/stsgen/mrm_stsgen_check.v
rtl/stsgen/mrm_stsgen_ksbuf.v
rtl/stsgen/mrm_stsgen.v

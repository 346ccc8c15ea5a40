# Zeroization clears every slot, the staging words and the job state from
# the cycle after the command (bound 16); eight key slots, two AES rounds,
# seeds below 2^26, bounded at 24 cycles
[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang --top mrm_stsgen_zeroize_formal -I . mrm_stsgen_sbox.v mrm_stsgen_aes.v mrm_stsgen_keystore.v mrm_stsgen_check.v mrm_stsgen_ksbuf.v mrm_stsgen.v mrm_stsgen_zeroize_formal.sv
prep -flatten -top mrm_stsgen_zeroize_formal

[files]
../../rtl/include/mrm_defs.vh
../../rtl/stsgen/mrm_stsgen_defs.vh
../../rtl/stsgen/mrm_stsgen_sbox.v
../../rtl/stsgen/mrm_stsgen_aes.v
../../rtl/stsgen/mrm_stsgen_keystore.v
../../rtl/stsgen/mrm_stsgen_check.v
../../rtl/stsgen/mrm_stsgen_ksbuf.v
../../rtl/stsgen/mrm_stsgen.v
mrm_stsgen_zeroize_formal.sv

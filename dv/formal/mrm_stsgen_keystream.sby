# No keystream block is used twice, and no key bit reaches an output other
# than the block data. Reduced size: two key slots, two AES rounds.
# range: the reserved range and the marks, bounded at 21 cycles (two key
#   checks, the second against the mark left by the first)
# counter: the counter and order of every started and delivered block,
#   bounded at 28 cycles (three blocks of a first job, its end, and the
#   key check, first block and delivery of a second job)
# isolation: two copies with different keys, k-induction at depth 4, so
#   the result holds at any depth
[tasks]
range
counter
isolation

[options]
range: mode bmc
range: depth 21
counter: mode bmc
counter: depth 28
isolation: mode prove
isolation: depth 4

[engines]
range: smtbmc yices
counter: smtbmc yices
isolation: smtbmc yices

[script]
range: read_slang -D STSGEN_PROVE_RANGE --top mrm_stsgen_keystream_formal -I . mrm_stsgen_sbox.v mrm_stsgen_aes.v mrm_stsgen_keystore.v mrm_stsgen_check.v mrm_stsgen_ksbuf.v mrm_stsgen.v mrm_stsgen_keystream_formal.sv
counter: read_slang -D STSGEN_PROVE_COUNTER --top mrm_stsgen_keystream_formal -I . mrm_stsgen_sbox.v mrm_stsgen_aes.v mrm_stsgen_keystore.v mrm_stsgen_check.v mrm_stsgen_ksbuf.v mrm_stsgen.v mrm_stsgen_keystream_formal.sv
isolation: read_slang -D STSGEN_PROVE_ISOLATION --top mrm_stsgen_keystream_formal -I . mrm_stsgen_sbox.v mrm_stsgen_aes.v mrm_stsgen_keystore.v mrm_stsgen_check.v mrm_stsgen_ksbuf.v mrm_stsgen.v mrm_stsgen_keystream_formal.sv
prep -flatten -top mrm_stsgen_keystream_formal

[files]
../../rtl/include/mrm_defs.vh
../../rtl/stsgen/mrm_stsgen_defs.vh
../../rtl/stsgen/mrm_stsgen_sbox.v
../../rtl/stsgen/mrm_stsgen_aes.v
../../rtl/stsgen/mrm_stsgen_keystore.v
../../rtl/stsgen/mrm_stsgen_check.v
../../rtl/stsgen/mrm_stsgen_ksbuf.v
../../rtl/stsgen/mrm_stsgen.v
mrm_stsgen_keystream_formal.sv

# The job descriptor and table generations that every unit reads hold from
# the key request until the job's record is handed to the DMA, with every
# input free.
# prove: property-directed reachability, so the result holds at any depth
# reach: a job handed off with a full queue behind it, found at step 16
[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 20

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -Iinclude -I. --top mrm_seq_desc_formal mrm_seq_validate.v mrm_seq_record.v mrm_seq.v mrm_seq_desc_formal.sv
prep -top mrm_seq_desc_formal
memory_map
opt -fast

[files]
include/mrm_defs.vh ../../rtl/include/mrm_defs.vh
include/mrm_span_defs.vh ../../rtl/include/mrm_span_defs.vh
../../rtl/seq/mrm_seq_validate.v
../../rtl/seq/mrm_seq_record.v
../../rtl/seq/mrm_seq.v
mrm_seq_desc_formal.sv
mrm_seq_formal_env.svh

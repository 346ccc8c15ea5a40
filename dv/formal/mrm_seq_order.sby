# Bounded proof that every job yields one record, in push order, and that
# the head job is handed off within 32 cycles when the other units answer
# within their limits, 40 cycles deep from reset
[options]
mode bmc
depth 40

[engines]
smtbmc yices

[script]
read_slang -Iinclude -I. --top mrm_seq_order_formal mrm_seq_validate.v mrm_seq_record.v mrm_seq.v mrm_seq_order_formal.sv
prep -top mrm_seq_order_formal
memory_map
opt -fast

[files]
include/mrm_defs.vh ../../rtl/include/mrm_defs.vh
include/mrm_span_defs.vh ../../rtl/include/mrm_span_defs.vh
../../rtl/seq/mrm_seq_validate.v
../../rtl/seq/mrm_seq_record.v
../../rtl/seq/mrm_seq.v
mrm_seq_order_formal.sv
mrm_seq_formal_env.svh

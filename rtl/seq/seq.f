rtl/seq/mrm_seq_validate.v
rtl/seq/mrm_seq_record.v
rtl/seq/mrm_seq.v

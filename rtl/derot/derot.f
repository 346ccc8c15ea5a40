rtl/derot/mrm_derot_cos_table.v
rtl/derot/mrm_derot_rotator.v
rtl/derot/mrm_derot.v

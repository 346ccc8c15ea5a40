rtl/mf/mrm_mf_tables.v
rtl/mf/mrm_mf_lane.v
rtl/mf/mrm_mf.v

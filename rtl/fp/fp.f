+incdir+rtl/fp
rtl/fp/mrm_fp_energy.v
rtl/fp/mrm_fp_floor.v
rtl/fp/mrm_fp_peak.v
rtl/fp/mrm_fp_search.v
rtl/fp/mrm_fp_edge.v
rtl/fp/mrm_fp_divider.v
rtl/fp/mrm_fp_fit.v
rtl/fp/mrm_fp_tpl.v
rtl/fp/mrm_fp_reader.v
rtl/fp/mrm_fp_span.v
rtl/fp/mrm_fp.v

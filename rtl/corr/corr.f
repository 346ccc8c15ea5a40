rtl/corr/mrm_corr_issue.v
rtl/corr/mrm_corr_window.v
rtl/corr/mrm_corr_bank.v
rtl/corr/mrm_corr_lanes.v
rtl/corr/mrm_corr.v

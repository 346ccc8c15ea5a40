rtl/top/mrm_core_frame.v
rtl/top/mrm_core.v

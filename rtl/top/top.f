-f rtl/top/core.f
rtl/top/mrm_inline.v

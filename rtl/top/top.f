rtl/top/mrm_inline.v

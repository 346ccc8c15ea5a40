+incdir+rtl/include
rtl/chk/mrm_chk_add.v
rtl/chk/mrm_chk_delay.v
rtl/chk/mrm_chk_window.v
rtl/chk/mrm_chk_lanes.v
rtl/chk/mrm_chk_coherence.v
rtl/chk/mrm_chk_blocks.v
rtl/chk/mrm_chk_early.v
rtl/chk/mrm_chk_eval.v
rtl/chk/mrm_chk.v

+incdir+rtl/include
-f rtl/common/common.f
-f rtl/ingress/ingress.f
-f rtl/derot/derot.f
-f rtl/mf/mf.f
rtl/fp/mrm_fp_tpl.v
-f rtl/stsgen/stsgen.f
-f rtl/sched/sched.f
-f rtl/chk/mrm_chk.f
-f rtl/seq/seq.f
-f rtl/regs/regs.f
-f rtl/dma/dma.f
-f rtl/top/core.f
rtl/top/mrm_verify.v

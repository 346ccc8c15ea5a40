+incdir+rtl/include
-f rtl/common/common.f
-f rtl/ingress/ingress.f
-f rtl/derot/derot.f
-f rtl/mf/mf.f
-f rtl/stsgen/stsgen.f
-f rtl/sched/sched.f
-f rtl/corr/corr.f
-f rtl/fp/fp.f
-f rtl/chk/mrm_chk.f
-f rtl/seq/seq.f
-f rtl/regs/regs.f
-f rtl/dma/dma.f
-f rtl/top/top.f

rtl/sched/mrm_sched_gapmul.v
rtl/sched/mrm_sched_resid.v
rtl/sched/mrm_sched_jitter.v
rtl/sched/mrm_sched_evbuf.v
rtl/sched/mrm_sched.v

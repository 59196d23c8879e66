rtl/sched/rsy_sched_fetch.v
rtl/sched/rsy_sched_drr.v
rtl/sched/rsy_sched.v

rtl/sched/rsy_sched.v

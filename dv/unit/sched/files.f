+incdir+rtl/include
-f rtl/sched/files.f
dv/checkers/rsy_sched_chk.sv
dv/unit/sched/rsy_sched_tb.sv

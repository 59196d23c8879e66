dv/checkers/rsy_sched_chk.sv

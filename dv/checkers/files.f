dv/checkers/rsy_sched_chk.sv
dv/checkers/rsy_cand_chk.sv

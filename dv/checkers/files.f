dv/checkers/rsy_sched_chk.sv
dv/checkers/rsy_cand_chk.sv
dv/checkers/rsy_lookup_chk.sv
dv/checkers/rsy_hsum_chk.sv
dv/checkers/rsy_peak_chk.sv
dv/checkers/rsy_pref_chk.sv
dv/checkers/rsy_rtn_chk.sv

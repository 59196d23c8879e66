dv/dd/checkers/rsy_dd_fetch_chk.sv
dv/dd/unit/fetch/rsy_dd_fetch_tb.sv
dv/dd/checkers/rsy_dd_progress_chk.sv

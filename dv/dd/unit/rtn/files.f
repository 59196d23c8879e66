dv/dd/checkers/rsy_dd_rtn_chk.sv
dv/dd/unit/rtn/rsy_dd_rtn_tb.sv

dv/dd/checkers/rsy_dd_tree_chk.sv
dv/dd/checkers/rsy_dd_progress_chk.sv
dv/dd/unit/tree/rsy_dd_tree_tb.sv

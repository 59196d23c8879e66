dv/dd/checkers/rsy_dd_regs_chk.sv
dv/dd/unit/regs/rsy_dd_regs_tb.sv

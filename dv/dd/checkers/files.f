dv/dd/checkers/rsy_dd_top_axi_chk.sv
dv/dd/checkers/rsy_dd_top_flow_chk.sv
dv/dd/checkers/rsy_dd_regs_chk.sv
dv/dd/checkers/rsy_dd_job_chk.sv
dv/dd/checkers/rsy_dd_fetch_chk.sv
dv/dd/checkers/rsy_dd_rtn_chk.sv
dv/dd/checkers/rsy_dd_tree_chk.sv
dv/dd/checkers/rsy_dd_out_chk.sv
dv/dd/checkers/rsy_dd_ring_chk.sv
dv/dd/checkers/rsy_dd_order_chk.sv
dv/dd/checkers/rsy_dd_order_out_chk.sv
dv/dd/checkers/rsy_dd_order_job_chk.sv
dv/dd/checkers/rsy_dd_progress_chk.sv

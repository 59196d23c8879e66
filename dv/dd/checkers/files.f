dv/dd/checkers/rsy_dd_top_axi_chk.sv
dv/dd/checkers/rsy_dd_top_flow_chk.sv

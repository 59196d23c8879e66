+incdir+dv/dd/tests
dv/tb/rsy_tb_pkg.sv
dv/dd/models/rsy_dd_ref_pkg.sv
dv/dd/tb/rsy_dd_tb_pkg.sv
dv/dd/tb/rsy_dd_host_if.sv
dv/models/rsy_hbm.sv
-f dv/dd/checkers/files.f
dv/dd/tb/rsy_dd_cover.sv
dv/dd/tb/rsy_dd_tb.sv

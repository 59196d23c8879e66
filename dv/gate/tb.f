+define+RSY_NETLIST
+incdir+dv/tests
dv/models/rsy_ref_pkg.sv
dv/models/rsy_upstream_pkg.sv
dv/tb/rsy_tb_pkg.sv
dv/tb/rsy_host_if.sv
dv/tb/rsy_host_pkg.sv
dv/models/rsy_hbm.sv
dv/tb/rsy_tb.sv

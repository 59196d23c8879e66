dv/models/rsy_ref_pkg.sv
dv/models/rsy_upstream_pkg.sv
dv/unit/ref/rsy_ref_tb.sv

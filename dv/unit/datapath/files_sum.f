+incdir+rtl/include
-f rtl/hsum/files.f
-f rtl/peak/files.f
dv/checkers/rsy_hsum_chk.sv
dv/checkers/rsy_peak_chk.sv
dv/unit/datapath/rsy_datapath_sum_tb.sv

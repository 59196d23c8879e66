+incdir+rtl/include
rtl/common/rsy_fifo.v
-f rtl/lookup/files.f
dv/checkers/rsy_lookup_chk.sv
dv/unit/datapath/rsy_datapath_lookup_tb.sv

+incdir+rtl/include
-f rtl/macros.f
rtl/common/rsy_ram_sp.v
-f rtl/pref/files.f
-f rtl/rtn/files.f
dv/checkers/rsy_pref_chk.sv
dv/checkers/rsy_rtn_chk.sv
dv/unit/pref/rsy_pref_tb.sv

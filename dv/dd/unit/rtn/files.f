+incdir+rtl/include
-f rtl/macros.f
rtl/common/rsy_ram_sp.v
-f rtl/dd/rtn/files.f
dv/dd/checkers/rsy_dd_rtn_chk.sv
dv/dd/unit/rtn/rsy_dd_rtn_tb.sv

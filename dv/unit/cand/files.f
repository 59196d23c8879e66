+incdir+rtl/include
rtl/common/rsy_fifo.v
rtl/common/rsy_ram_rf.v
-f rtl/macros.f
-f rtl/cand/files.f
dv/checkers/rsy_cand_chk.sv
dv/unit/cand/tb_cand.sv

+incdir+rtl/include
-f rtl/macros.f
rtl/common/rsy_ram_sp.v
rtl/common/rsy_fifo.v
-f rtl/dd/out/files.f
dv/dd/checkers/rsy_dd_out_chk.sv
dv/dd/checkers/rsy_dd_order_out_chk.sv
dv/dd/unit/out/rsy_dd_out_tb.sv
dv/dd/checkers/rsy_dd_progress_chk.sv

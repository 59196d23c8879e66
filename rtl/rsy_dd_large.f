+define+RSY_LARGE
+incdir+rtl/include
rtl/common/rsy_reset_sync.v
rtl/common/rsy_ram_sp.v
rtl/common/rsy_ram_rf.v
rtl/common/rsy_fifo.v
-f rtl/dd/regs/files.f
-f rtl/dd/job/files.f
-f rtl/dd/fetch/files.f
-f rtl/dd/rtn/files.f
-f rtl/dd/tree/files.f
-f rtl/dd/out/files.f
rtl/dd/rsy_dd_top.v

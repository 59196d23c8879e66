+define+RSY_LARGE
+incdir+rtl/include
rtl/common/rsy_reset_sync.v
rtl/common/rsy_ram_sp.v
rtl/common/rsy_ram_rf.v
rtl/common/rsy_fifo.v
-f rtl/sched/files.f
-f rtl/pref/files.f
-f rtl/rtn/files.f
-f rtl/lookup/files.f
-f rtl/hsum/files.f
-f rtl/peak/files.f
-f rtl/cand/files.f
rtl/rsy_top.v

+define+RSY_LARGE
+incdir+rtl/include
rtl/common/rsy_ram_rf.v
-f rtl/macros.f
-f rtl/dd/tree/files.f
-f dv/dd/unit/tree/files.f

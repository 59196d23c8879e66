+define+RSY_LARGE
+incdir+rtl/include
-f rtl/macros.f
rtl/common/rsy_ram_sp.v
-f rtl/dd/rtn/files.f
-f dv/dd/unit/rtn/files.f

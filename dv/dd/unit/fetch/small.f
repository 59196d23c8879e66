+define+RSY_SMALL
+incdir+rtl/include
-f rtl/macros.f
rtl/common/rsy_fifo.v
rtl/common/rsy_ram_sp.v
-f rtl/dd/fetch/files.f
-f dv/dd/unit/fetch/files.f

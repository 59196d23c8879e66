+define+RSY_SMALL
+incdir+rtl/include
-f rtl/dd/regs/files.f
-f dv/dd/unit/regs/files.f

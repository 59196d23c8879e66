+define+RSY_LARGE
+incdir+rtl/include
-f rtl/macros.f

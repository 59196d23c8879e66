+define+RSY_SMALL
+incdir+rtl/include
-f rtl/macros.f

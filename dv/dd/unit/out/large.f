+define+RSY_LARGE
-f dv/dd/unit/out/files.f

+define+RSY_SMALL
-f dv/dd/unit/out/files.f

+define+RSY_LARGE
-f dv/dd/unit/rtn/files.f

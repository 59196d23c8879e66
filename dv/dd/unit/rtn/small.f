+define+RSY_SMALL
-f dv/dd/unit/rtn/files.f

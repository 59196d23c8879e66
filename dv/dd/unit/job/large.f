+define+RSY_LARGE
-f dv/dd/unit/job/files.f

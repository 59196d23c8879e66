+define+RSY_SMALL
-f dv/dd/unit/job/files.f

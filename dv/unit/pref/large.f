+define+RSY_LARGE
-f dv/unit/pref/files.f

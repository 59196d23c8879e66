+define+RSY_SMALL
-f dv/unit/pref/files.f

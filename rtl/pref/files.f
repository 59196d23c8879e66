rtl/pref/rsy_pref.v

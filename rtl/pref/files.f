rtl/pref/rsy_pref_ring.v
rtl/pref/rsy_pref_gen.v
rtl/pref/rsy_pref_setup.v
rtl/pref/rsy_pref_min.v
rtl/pref/rsy_pref_arb.v
rtl/pref/rsy_pref_tags.v
rtl/pref/rsy_pref_ram.v
rtl/pref/rsy_pref.v

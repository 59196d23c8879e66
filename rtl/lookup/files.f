rtl/lookup/rsy_lookup.v

rtl/lookup/rsy_lookup_count.v
rtl/lookup/rsy_lookup_lane.v
rtl/lookup/rsy_lookup_interp.v
rtl/lookup/rsy_lookup.v

rtl/peak/rsy_peak.v

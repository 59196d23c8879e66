rtl/hsum/rsy_hsum.v

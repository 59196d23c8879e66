rtl/hsum/rsy_hsum_tree.v
rtl/hsum/rsy_hsum.v

rtl/dd/tree/rsy_dd_tree.v

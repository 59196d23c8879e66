rtl/dd/tree/rsy_dd_tree_reader.v
rtl/dd/tree/rsy_dd_tree_step.v
rtl/dd/tree/rsy_dd_tree_round.v
rtl/dd/tree/rsy_dd_tree_obuf.v
rtl/dd/tree/rsy_dd_tree_ctrl.v
rtl/dd/tree/rsy_dd_tree.v

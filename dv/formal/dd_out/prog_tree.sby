[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --std 1800-2017 -D RSY_SMALL -I . rsy_ram_rf.v rsy_dd_tree_reader.v rsy_dd_tree_step.v rsy_dd_tree_round.v rsy_dd_tree_obuf.v rsy_dd_tree_ctrl.v rsy_dd_tree.v rsy_dd_prog_tree_formal.sv --top rsy_dd_prog_tree_formal
prep -top rsy_dd_prog_tree_formal
async2sync
flatten
setundef -undriven -anyseq
opt_clean

[files]
../../../rtl/include/rsy_dd_params.vh
../../../rtl/include/rsy_dd_params_small.vh
../../../rtl/include/rsy_dd_params_large.vh
../../../rtl/include/rsy_dd_defs.vh
../../../rtl/common/rsy_ram_rf.v
../../../rtl/dd/tree/rsy_dd_tree_reader.v
../../../rtl/dd/tree/rsy_dd_tree_step.v
../../../rtl/dd/tree/rsy_dd_tree_round.v
../../../rtl/dd/tree/rsy_dd_tree_obuf.v
../../../rtl/dd/tree/rsy_dd_tree_ctrl.v
../../../rtl/dd/tree/rsy_dd_tree.v
rsy_dd_prog_tree_formal.sv

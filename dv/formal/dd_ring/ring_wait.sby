[options]
mode bmc
depth 20

[engines]
smtbmc yices

[script]
read_slang -D RSY_SMALL -I . --top rsy_dd_wait_formal rsy_dd_fetch_gen.v rsy_dd_tree_reader.v rsy_dd_wait_formal.sv
prep -top rsy_dd_wait_formal
async2sync
dffunmap

[files]
../../../rtl/include/rsy_dd_params.vh
../../../rtl/include/rsy_dd_params_small.vh
../../../rtl/include/rsy_dd_params_large.vh
../../../rtl/include/rsy_dd_defs.vh
../../../rtl/dd/fetch/rsy_dd_fetch_gen.v
../../../rtl/dd/tree/rsy_dd_tree_reader.v
rsy_dd_wait_formal.sv

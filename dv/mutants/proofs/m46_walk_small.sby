[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D RSY_SMALL -I . --top m46_walk gold.v gate.v m46_walk.sv
prep -top m46_walk
async2sync
dffunmap

[files]
../../../rtl/include/rsy_dd_params.vh
../../../rtl/include/rsy_dd_params_small.vh
../../../rtl/include/rsy_dd_params_large.vh
../../../rtl/include/rsy_dd_defs.vh
gold.v
gate.v
m46_walk.sv

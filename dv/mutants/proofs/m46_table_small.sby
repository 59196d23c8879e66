[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D RSY_SMALL -I . --top m46_table fakeram7_64x256.v rsy_ram_sp.v rsy_fifo.v rsy_dd_fetch_table.v m46_table.sv
prep -top m46_table
async2sync
dffunmap

[files]
../../../rtl/include/rsy_dd_params.vh
../../../rtl/include/rsy_dd_params_small.vh
../../../rtl/include/rsy_dd_params_large.vh
../../../rtl/include/rsy_dd_defs.vh
../../../rtl/macros/fakeram7_64x256.v
../../../rtl/common/rsy_ram_sp.v
../../../rtl/common/rsy_fifo.v
../../../rtl/dd/fetch/rsy_dd_fetch_table.v
m46_table.sv

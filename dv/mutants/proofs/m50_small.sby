[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D RSY_SMALL -I . --top m50_rready fakeram7_64x256.v fakeregfile_64x64.v rsy_ram_sp.v rsy_dd_rtn_ring.v gold.v m50_rready.sv
prep -top m50_rready
async2sync
dffunmap

[files]
../../../rtl/include/rsy_dd_params.vh
../../../rtl/include/rsy_dd_params_small.vh
../../../rtl/include/rsy_dd_params_large.vh
../../../rtl/include/rsy_dd_defs.vh
../../../rtl/macros/fakeram7_64x256.v
../../../rtl/macros/fakeregfile_64x64.v
../../../rtl/common/rsy_ram_sp.v
../../../rtl/dd/rtn/rsy_dd_rtn_ring.v
gold.v
m50_rready.sv

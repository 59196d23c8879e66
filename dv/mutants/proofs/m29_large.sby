[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D RSY_LARGE -I . --top m29_grant fakeram7_64x256.v rsy_ram_sp.v rsy_pref_ram.v m29_grant.sv
prep -top m29_grant
async2sync
dffunmap

[files]
../../../rtl/include/rsy_params.vh
../../../rtl/include/rsy_params_small.vh
../../../rtl/include/rsy_params_large.vh
../../../rtl/include/rsy_defs.vh
../../../rtl/macros/fakeram7_64x256.v
../../../rtl/common/rsy_ram_sp.v
../../../rtl/pref/rsy_pref_ram.v
m29_grant.sv

[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang -D RSY_SMALL -I . --top rsy_dd_fetch_formal rsy_dd_fetch_stubs.sv rsy_dd_fetch_tags.v rsy_dd_fetch_gen.v rsy_dd_fetch_arb.v rsy_dd_fetch_ar.v rsy_dd_fetch.v rsy_dd_fetch_formal.sv
prep -top rsy_dd_fetch_formal
async2sync
dffunmap

[files]
../../../rtl/include/rsy_dd_params.vh
../../../rtl/include/rsy_dd_params_small.vh
../../../rtl/include/rsy_dd_params_large.vh
../../../rtl/include/rsy_dd_defs.vh
../../../rtl/dd/fetch/rsy_dd_fetch_tags.v
../../../rtl/dd/fetch/rsy_dd_fetch_gen.v
../../../rtl/dd/fetch/rsy_dd_fetch_arb.v
../../../rtl/dd/fetch/rsy_dd_fetch_ar.v
../../../rtl/dd/fetch/rsy_dd_fetch.v
rsy_dd_fetch_stubs.sv
rsy_dd_fetch_formal.sv

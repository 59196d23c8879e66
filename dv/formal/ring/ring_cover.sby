[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang -D RSY_SMALL -I . --top rsy_ring_formal rsy_pref_ring.v rsy_pref_tags.v rsy_rtn.v rsy_ring_formal.sv
prep -top rsy_ring_formal
async2sync
dffunmap

[files]
../../../rtl/include/rsy_params.vh
../../../rtl/include/rsy_params_small.vh
../../../rtl/include/rsy_params_large.vh
../../../rtl/include/rsy_defs.vh
../../../rtl/pref/rsy_pref_ring.v
../../../rtl/pref/rsy_pref_tags.v
../../../rtl/rtn/rsy_rtn.v
rsy_ring_formal.sv

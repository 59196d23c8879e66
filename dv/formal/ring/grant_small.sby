[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D RSY_SMALL -I . --top rsy_grant_formal fakeram7_64x256.v rsy_ram_sp.v rsy_pref_ram.v rsy_pref_setup.v rsy_pref_gen.v rsy_pref_min.v rsy_pref_arb.v rsy_pref_tags.v rsy_pref_ring.v rsy_pref.v rsy_grant_formal.sv
prep -top rsy_grant_formal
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
../../../rtl/pref/rsy_pref_setup.v
../../../rtl/pref/rsy_pref_gen.v
../../../rtl/pref/rsy_pref_min.v
../../../rtl/pref/rsy_pref_arb.v
../../../rtl/pref/rsy_pref_tags.v
../../../rtl/pref/rsy_pref_ring.v
../../../rtl/pref/rsy_pref.v
rsy_grant_formal.sv

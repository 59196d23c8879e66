[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D RSY_SMALL -I . --top rsy_dd_rtn_formal rsy_ram_pins.sv rsy_dd_rtn_ring.v rsy_dd_rtn.v rsy_dd_rtn_formal.sv
prep -top rsy_dd_rtn_formal
async2sync
dffunmap

[files]
../../../rtl/include/rsy_dd_params.vh
../../../rtl/include/rsy_dd_params_small.vh
../../../rtl/include/rsy_dd_params_large.vh
../../../rtl/include/rsy_dd_defs.vh
../../../rtl/dd/rtn/rsy_dd_rtn_ring.v
../../../rtl/dd/rtn/rsy_dd_rtn.v
rsy_ram_pins.sv
rsy_dd_rtn_formal.sv

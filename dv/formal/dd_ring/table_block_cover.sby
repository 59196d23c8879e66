[options]
mode cover
depth 30

[engines]
smtbmc yices

[script]
read_slang -D RSY_SMALL -I . --top rsy_dd_table_formal rsy_ram_pins.sv rsy_fifo.v rsy_dd_fetch_table.v rsy_dd_table_formal.sv
prep -top rsy_dd_table_formal
async2sync
dffunmap

[files]
../../../rtl/include/rsy_dd_params.vh
../../../rtl/include/rsy_dd_params_small.vh
../../../rtl/include/rsy_dd_params_large.vh
../../../rtl/include/rsy_dd_defs.vh
../../../rtl/common/rsy_fifo.v
rsy_ram_pins.sv
../../../rtl/dd/fetch/rsy_dd_fetch_table.v
rsy_dd_table_formal.sv

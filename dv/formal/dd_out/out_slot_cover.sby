[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang --std 1800-2017 -D RSY_SMALL -I . rsy_fifo.v rsy_ram_sp.v fakeram7_64x256_pins.v rsy_dd_out_bank.v rsy_dd_out_buf.v rsy_dd_out_w.v rsy_dd_out_slot_formal.sv --top rsy_dd_out_slot_formal
prep -top rsy_dd_out_slot_formal
async2sync
flatten
setundef -undriven -anyseq
opt_clean

[files]
../../../rtl/include/rsy_dd_params.vh
../../../rtl/include/rsy_dd_params_small.vh
../../../rtl/include/rsy_dd_params_large.vh
../../../rtl/include/rsy_dd_defs.vh
../../../rtl/common/rsy_fifo.v
../../../rtl/common/rsy_ram_sp.v
fakeram7_64x256_pins.v
../../../rtl/dd/out/rsy_dd_out_bank.v
../../../rtl/dd/out/rsy_dd_out_buf.v
../../../rtl/dd/out/rsy_dd_out_w.v
rsy_dd_out_slot_formal.sv

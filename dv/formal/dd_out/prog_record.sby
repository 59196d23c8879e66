[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --std 1800-2017 -D RSY_SMALL -I . rsy_dd_out_rec.v rsy_dd_prog_record_formal.sv --top rsy_dd_prog_record_formal
prep -top rsy_dd_prog_record_formal
async2sync
flatten
setundef -undriven -anyseq
opt_clean

[files]
../../../rtl/include/rsy_dd_params.vh
../../../rtl/include/rsy_dd_params_small.vh
../../../rtl/include/rsy_dd_params_large.vh
../../../rtl/include/rsy_dd_defs.vh
../../../rtl/dd/out/rsy_dd_out_rec.v
rsy_dd_prog_record_formal.sv

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --std 1800-2017 -D RSY_SMALL -I . rsy_fifo.v rsy_ram_sp.v fakeram7_64x256_pins.v rsy_dd_job_check.v rsy_dd_job.v rsy_dd_fetch_tags.v rsy_dd_fetch_gen.v rsy_dd_fetch_arb.v rsy_dd_fetch_walk.v rsy_dd_fetch_table.v rsy_dd_fetch_ar.v rsy_dd_fetch.v rsy_dd_order_formal.sv --top rsy_dd_order_formal
prep -top rsy_dd_order_formal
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
../../../rtl/dd/job/rsy_dd_job_check.v
../../../rtl/dd/job/rsy_dd_job.v
../../../rtl/dd/fetch/rsy_dd_fetch_tags.v
../../../rtl/dd/fetch/rsy_dd_fetch_gen.v
../../../rtl/dd/fetch/rsy_dd_fetch_arb.v
../../../rtl/dd/fetch/rsy_dd_fetch_walk.v
../../../rtl/dd/fetch/rsy_dd_fetch_table.v
../../../rtl/dd/fetch/rsy_dd_fetch_ar.v
../../../rtl/dd/fetch/rsy_dd_fetch.v
rsy_dd_order_formal.sv

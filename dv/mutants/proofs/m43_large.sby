[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D RSY_LARGE -I . --top m43_arm m43_ram.v rsy_ram_sp.v rsy_fifo.v rsy_dd_job_check.v rsy_dd_job.v gold.v gate.v m43_arm.sv
prep -top m43_arm
async2sync
dffunmap
setundef -undriven -anyseq

[files]
../../../rtl/include/rsy_dd_params.vh
../../../rtl/include/rsy_dd_params_small.vh
../../../rtl/include/rsy_dd_params_large.vh
../../../rtl/include/rsy_dd_defs.vh
../../../rtl/common/rsy_ram_sp.v
../../../rtl/common/rsy_fifo.v
../../../rtl/dd/job/rsy_dd_job_check.v
../../../rtl/dd/job/rsy_dd_job.v
gold.v
gate.v
m43_ram.v
m43_arm.sv

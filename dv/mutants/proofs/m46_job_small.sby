[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D RSY_SMALL -I . --top m46_job rsy_dd_job_check.v rsy_dd_job.v m46_job.sv
prep -top m46_job
async2sync
dffunmap

[files]
../../../rtl/include/rsy_dd_params.vh
../../../rtl/include/rsy_dd_params_small.vh
../../../rtl/include/rsy_dd_params_large.vh
../../../rtl/include/rsy_dd_defs.vh
../../../rtl/dd/job/rsy_dd_job_check.v
../../../rtl/dd/job/rsy_dd_job.v
m46_job.sv

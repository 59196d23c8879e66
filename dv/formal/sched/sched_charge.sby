[options]
mode prove

[engines]
abc pdr

[script]
read_slang --std 1800-2017 -D RSY_SMALL -D RSY_FORMAL_CHARGE -I . rsy_sched_fetch.v rsy_sched_drr.v rsy_sched.v rsy_sched_formal.sv --top rsy_sched_formal
prep -top rsy_sched_formal
flatten
techmap t:$shiftx t:$shift
opt_clean
setundef -anyseq

[files]
../../../rtl/include/rsy_params.vh
../../../rtl/include/rsy_params_small.vh
../../../rtl/include/rsy_params_large.vh
../../../rtl/include/rsy_defs.vh
../../../rtl/sched/rsy_sched_fetch.v
../../../rtl/sched/rsy_sched_drr.v
../../../rtl/sched/rsy_sched.v
rsy_sched_formal.sv

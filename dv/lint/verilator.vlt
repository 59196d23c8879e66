`verilator_config

// Every module includes the whole constant set of rsy_params.vh, so most of
// the shared RSY_ localparams are unused in any one module.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'RSY_*"

// The reset synchronizer flops are cleared asynchronously by rst_n and their
// output is the asynchronous reset of the rest of the block, which is its job.
lint_off -rule SYNCASYNCNET -file "*rtl/common/rsy_reset_sync.v"

// Every peak instance emits the same item in the same cycle, so the top level
// takes valid, slot, bin, last and nodata from level 0 only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsy_top.v" -match "*'peak_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsy_top.v" -match "*'peak_slot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsy_top.v" -match "*'peak_bin'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsy_top.v" -match "*'peak_last'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsy_top.v" -match "*'peak_nodata'*"

// The last register-file column is padded to the 64-bit macro width, and the
// read bits of the padding are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rsy_ram_rf.v" -match "*'rdata_pad'*"

// The dedispersion engine's register bank ignores PSTRB, PPROT and the byte
// bits of PADDR, as its specification says.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dd/regs/rsy_dd_regs.v" -match "*'apb_paddr'[1:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dd/regs/rsy_dd_regs.v" -match "*'apb_pstrb'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dd/regs/rsy_dd_regs.v" -match "*'apb_pprot'*"

// The read return unit keeps no per-job state: each tag's flags are set when
// its AR is accepted, so the job start is not needed there.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dd/rtn/rsy_dd_rtn.v" -match "*'job_start'*"

// Every write of the dedispersion engine uses AWID 0, so the output writer
// takes B responses in order without looking at BID.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dd/out/rsy_dd_out.v" -match "*'axi_bid'*"

// Valid descriptors hold OUT_BASE and OUT_PITCH at multiples of 64 and T_out
// at a multiple of S, so the output writer drops those low bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dd/out/rsy_dd_out_sched.v" -match "*'job_out_base'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dd/out/rsy_dd_out_sched.v" -match "*'job_out_pitch'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dd/out/rsy_dd_out_sched.v" -match "*'job_tout'*"

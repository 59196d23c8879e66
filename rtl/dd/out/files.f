rtl/dd/out/rsy_dd_out_asm.v
rtl/dd/out/rsy_dd_out_bank.v
rtl/dd/out/rsy_dd_out_buf.v
rtl/dd/out/rsy_dd_out_sched.v
rtl/dd/out/rsy_dd_out_w.v
rtl/dd/out/rsy_dd_out_rec.v
rtl/dd/out/rsy_dd_out.v

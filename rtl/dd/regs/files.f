rtl/dd/regs/rsy_dd_regs_counter.v
rtl/dd/regs/rsy_dd_regs.v

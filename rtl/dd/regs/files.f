rtl/dd/regs/rsy_dd_regs.v

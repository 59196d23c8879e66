rtl/cand/rsy_cand.v
rtl/cand/rsy_regs.v

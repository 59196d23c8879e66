rtl/cand/rsy_regs_counter.v
rtl/cand/rsy_regs_queue.v
rtl/cand/rsy_regs.v
rtl/cand/rsy_cand_buffer.v
rtl/cand/rsy_cand_filter.v
rtl/cand/rsy_cand_pack.v
rtl/cand/rsy_cand_axi.v
rtl/cand/rsy_cand_credit.v
rtl/cand/rsy_cand.v

rtl/dd/rtn/rsy_dd_rtn_ring.v
rtl/dd/rtn/rsy_dd_rtn.v

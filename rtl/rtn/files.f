rtl/rtn/rsy_rtn.v

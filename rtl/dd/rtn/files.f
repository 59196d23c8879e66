rtl/dd/rtn/rsy_dd_rtn.v

rtl/dd/fetch/rsy_dd_fetch.v

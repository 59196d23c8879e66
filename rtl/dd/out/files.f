rtl/dd/out/rsy_dd_out.v

rtl/dd/fetch/rsy_dd_fetch_tags.v
rtl/dd/fetch/rsy_dd_fetch_gen.v
rtl/dd/fetch/rsy_dd_fetch_arb.v
rtl/dd/fetch/rsy_dd_fetch_walk.v
rtl/dd/fetch/rsy_dd_fetch_table.v
rtl/dd/fetch/rsy_dd_fetch_ar.v
rtl/dd/fetch/rsy_dd_fetch.v

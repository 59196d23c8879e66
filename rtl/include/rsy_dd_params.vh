// build selection, one define per .f list
`ifdef RSY_SMALL
`include "rsy_dd_params_small.vh"
`elsif RSY_LARGE
`include "rsy_dd_params_large.vh"
`else
// neither define given: stop the compile
`RSY_DD_BUILD_NOT_SELECTED
`endif
`include "rsy_dd_defs.vh"

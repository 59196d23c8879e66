`include "rsy_params.vh"

// the lane's rd_valid output is its rd_valid_q, so a grant without a request is all the fault
// could turn into a difference
module m29_grant (
  input wire clk,
  input wire rst_n,
  input wire rtn_wr_valid,
  input wire [RSY_PAIR_W-1:0] rtn_wr_pair,
  input wire [1:0] rtn_wr_bank,
  input wire [RSY_RAM_AW-1:0] rtn_wr_addr,
  input wire [2*RSY_RAM_DW-1:0] rtn_wr_data,
  input wire [RSY_H-1:0] lkp_rd_valid,
  input wire [RSY_H*RSY_RING_WORD_W-1:0] lkp_rd_word
);
  wire [RSY_H-1:0] pref_rd_grant;
  wire [RSY_H-1:0] pref_rd_dvalid;
  wire [RSY_H*RSY_RAM_DW-1:0] pref_rd_data;

  rsy_pref_ram u_ram (.*);

  always @(*) assert ((pref_rd_grant & ~lkp_rd_valid) == '0);
endmodule

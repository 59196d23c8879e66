module rsy_hsum_chk (
  clk,
  rst_n,
  lkp_term_valid,
  lkp_term_slot,
  lkp_term_bin,
  lkp_term_last,
  lkp_term_nodata,
  hsum_valid,
  hsum_slot,
  hsum_bin,
  hsum_last,
  hsum_nodata,
  hsum_sum
);
  `include "rsy_params.vh"

  localparam LV = RSY_LEVELS;

  input wire clk;
  input wire rst_n;
  input wire lkp_term_valid;
  input wire lkp_term_slot;
  input wire [RSY_BIN_W-1:0] lkp_term_bin;
  input wire lkp_term_last;
  input wire lkp_term_nodata;
  input wire hsum_valid;
  input wire hsum_slot;
  input wire [RSY_BIN_W-1:0] hsum_bin;
  input wire hsum_last;
  input wire hsum_nodata;
  input wire [LV*RSY_SUM_W-1:0] hsum_sum;

  // every level of an item leaves in one cycle, a fixed time after it entered
  reg [LV-1:0] settled_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled_q <= '0;
    else settled_q <= {settled_q[LV-2:0], 1'b1};
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q[LV-1] |-> (hsum_valid == $past(
    lkp_term_valid, LV
  )));

  a_fields :
  assert property (@(posedge clk) disable iff (!rst_n) hsum_valid |-> (hsum_slot == $past(
    lkp_term_slot, LV
  )) && (hsum_bin == $past(
    lkp_term_bin, LV
  )) && (hsum_last == $past(
    lkp_term_last, LV
  )) && (hsum_nodata == $past(
    lkp_term_nodata, LV
  )));

  a_sums_known :
  assert property (@(posedge clk) disable iff (!rst_n) hsum_valid && !hsum_nodata |-> !$isunknown(
    hsum_sum
  ));

endmodule

bind rsy_hsum rsy_hsum_chk u_hsum_chk (.*);

`include "rsy_dd_params.vh"

// the fault drops rready_q from the descriptor beat's qualifier, so it can only matter in a
// cycle with axi_rvalid high and rready_q low
module m50_rready (
  input wire clk,
  input wire rst_n,
  input wire axi_rvalid,
  input wire [RSY_DD_AXI_IDW-1:0] axi_rid,
  input wire [RSY_DD_AXI_DW-1:0] axi_rdata,
  input wire [1:0] axi_rresp,
  input wire axi_rlast,
  input wire job_start,
  input wire job_stop,
  input wire fetch_tag_valid,
  input wire [RSY_DD_TAG_W-1:0] fetch_tag_id,
  input wire [RSY_DD_ROW_W-1:0] fetch_tag_ring,
  input wire [RSY_DD_SLOT_W-1:0] fetch_tag_slot,
  input wire [RSY_DD_BURST_W-1:0] fetch_tag_word,
  input wire [RSY_DD_R-1:0] tree_ring_read,
  input wire [RSY_DD_R*RSY_DD_RING_AW-1:0] tree_ring_addr
);
  wire axi_rready;
  wire rtn_tag_free;
  wire [RSY_DD_TAG_W-1:0] rtn_tag_free_id;
  wire rtn_row_error;
  wire rtn_desc_valid;
  wire [RSY_DD_AXI_DW-1:0] rtn_desc_data;
  wire [1:0] rtn_desc_resp;
  wire rtn_desc_last;
  wire rtn_table_valid;
  wire [RSY_DD_AXI_DW-1:0] rtn_table_data;
  wire [1:0] rtn_table_resp;
  wire rtn_table_last;
  wire rtn_fill_valid;
  wire [RSY_DD_ROW_W-1:0] rtn_fill_ring;
  wire [RSY_DD_SLOT_W-1:0] rtn_fill_slot;
  wire [RSY_DD_R-1:0] rtn_ring_grant;
  wire [RSY_DD_R*RSY_DD_AXI_DW-1:0] rtn_ring_data;

  rsy_dd_rtn_gold gold (.*);

  // the check starts in reset
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;
  always @(*) if (init_q) assume (!rst_n);

  // The memory is reset with the engine and returns beats only for reads it has accepted. The
  // first AR needs CTRL.ENABLE, whose APB write ends three cycles after the reset release at the
  // earliest, so no beat can arrive in reset or in the three cycles after it.
  reg [1:0] since_reset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset_q <= 2'd0;
    else if (since_reset_q != 2'd3) since_reset_q <= since_reset_q + 2'd1;
  end

  always @(*) if (!rst_n || since_reset_q != 2'd3) assume (!axi_rvalid);

  always @(*) assert (!axi_rvalid || gold.rready_q);
endmodule

`include "rsy_params.vh"

module rsy_grant_formal (
  input wire clk,
  input wire rst_n,
  input wire sched_disp_valid,
  input wire sched_disp_slot,
  input wire [RSY_JOB_SLOTS-1:0] sched_slot_valid,
  input wire [RSY_JOB_SLOTS*RSY_NBINS_W-1:0] sched_slot_nbins,
  input wire [RSY_JOB_SLOTS*RSY_AXI_AW-1:0] sched_slot_addr,
  input wire [RSY_JOB_SLOTS-1:0] sched_slot_kill,
  input wire sched_ar_valid,
  input wire [RSY_AXI_IDW-1:0] sched_ar_id,
  input wire [RSY_AXI_AW-1:0] sched_ar_addr,
  input wire [7:0] sched_ar_len,
  input wire axi_arready,
  input wire rtn_tag_free_valid,
  input wire [RSY_TAG_W-1:0] rtn_tag_free_id,
  input wire rtn_land_valid,
  input wire [RSY_LANE_W-1:0] rtn_land_ring,
  input wire [RSY_SLOT_W-1:0] rtn_land_slot,
  input wire rtn_land_job,
  input wire rtn_wr_valid,
  input wire [RSY_PAIR_W-1:0] rtn_wr_pair,
  input wire [1:0] rtn_wr_bank,
  input wire [RSY_RAM_AW-1:0] rtn_wr_addr,
  input wire [2*RSY_RAM_DW-1:0] rtn_wr_data,
  input wire [RSY_H-1:0] lkp_rd_valid,
  input wire [RSY_H*RSY_RING_WORD_W-1:0] lkp_rd_word,
  input wire [RSY_H-1:0] lkp_ring_release
);
  wire pref_sched_ar_ready;
  wire axi_arvalid;
  wire [RSY_AXI_IDW-1:0] axi_arid;
  wire [RSY_AXI_AW-1:0] axi_araddr;
  wire [7:0] axi_arlen;
  wire [2:0] axi_arsize;
  wire [1:0] axi_arburst;
  wire pref_tag_valid;
  wire [RSY_TAG_W-1:0] pref_tag_id;
  wire [RSY_LANE_W-1:0] pref_tag_ring;
  wire [RSY_SLOT_W-1:0] pref_tag_slot;
  wire pref_tag_job;
  wire [RSY_H-1:0] pref_rd_grant;
  wire [RSY_H-1:0] pref_rd_dvalid;
  wire [RSY_H*RSY_RAM_DW-1:0] pref_rd_data;
  wire [RSY_H*RSY_RING_SLOTS-1:0] pref_ring_alloc;
  wire [RSY_H*RSY_RING_SLOTS-1:0] pref_ring_landed;
  wire [RSY_H*RSY_RING_SLOTS-1:0] pref_ring_first;
  wire [RSY_H*RSY_SLOT_W-1:0] pref_ring_rdptr;
  wire [RSY_JOB_SLOTS-1:0] pref_job_idle;
  wire pref_count_burst;

  rsy_pref dut (.*);

  // the check starts in reset
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;
  always @(*) if (init_q) assume (!rst_n);

  // the router lands only an open slot, as the ring proof shows
  always @(*) begin
    if (rtn_land_valid) begin
      assume (pref_ring_alloc[rtn_land_ring*RSY_RING_SLOTS+rtn_land_slot]);
      assume (!pref_ring_landed[rtn_land_ring*RSY_RING_SLOTS+rtn_land_slot]);
    end
  end

  // one arbitration is in flight at a time
  wire [4:0] arb_stage;

`ifdef RSY_LARGE
  assign arb_stage = {
    dut.u_arb.delta_valid_q,
    dut.u_arb.key_valid_q,
    dut.u_arb.g_stage[0].g_reg.out_valid_q,
    dut.u_arb.g_stage[1].g_reg.out_valid_q,
    dut.u_arb.win_valid
  };
`else
  assign arb_stage = {
    dut.u_arb.delta_valid_q,
    dut.u_arb.key_valid_q,
    dut.u_arb.g_stage[0].g_reg.out_valid_q,
    1'b0,
    dut.u_arb.win_valid
  };
`endif

  // every ring holds at most its slots, allocated between its pointers
  genvar lane;
  genvar slot;
  generate
    for (lane = 0; lane < RSY_H; lane = lane + 1) begin : g_ring
      wire [RSY_SLOT_W:0] wrptr;
      wire [RSY_SLOT_W:0] rdptr;
      wire [RSY_SLOT_W:0] count;
      wire [RSY_RING_SLOTS-1:0] span;

      assign wrptr = dut.g_gen[lane].u_gen.u_ring.wrptr_q;
      assign rdptr = dut.g_gen[lane].u_gen.u_ring.rdptr_q;
      assign count = wrptr - rdptr;

      for (slot = 0; slot < RSY_RING_SLOTS; slot = slot + 1) begin : g_slot
        wire [RSY_SLOT_W-1:0] offset;

        assign offset = slot[RSY_SLOT_W-1:0] - rdptr[RSY_SLOT_W-1:0];
        assign span[slot] = {1'b0, offset} < count;
      end

      always @(*) begin
        if (rst_n && !init_q) begin
          assert (count <= RSY_RING_SLOTS);
          assert (dut.g_gen[lane].u_gen.u_ring.alloc_q == span);
          assert ((dut.g_gen[lane].u_gen.u_ring.landed_q & ~span) == 0);
        end
      end
    end
  endgenerate

  always @(*) begin
    if (rst_n && !init_q) begin
      assert ((arb_stage & (arb_stage - 5'd1)) == 5'd0);
      assert (!dut.grant || (dut.gen_req[dut.win_index] && dut.gen_job[dut.win_index] == dut.win_job));
    end
  end
endmodule

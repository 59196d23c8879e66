`include "rsy_params.vh"

// job_q is read only through pref_tag_job, which counts only with pref_tag_valid. Its one write
// is the AR stage taking a generator grant, copied below as the write condition.
module m02_first_write (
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

  rsy_pref_gate gate (.*);

  reg written_q;

  // the check starts in reset
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;
  always @(*) if (init_q) assume (!rst_n);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) written_q <= 1'b0;
    else if (gate.ar_open && !sched_ar_valid && gate.grant) written_q <= 1'b1;
  end

  always @(*) begin
    assert (!gate.spectrum_q || written_q);
    assert (!pref_tag_valid || written_q);
  end
endmodule

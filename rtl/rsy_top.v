module rsy_top (
  clk,
  rst_n,
  axi_arvalid,
  axi_arready,
  axi_arid,
  axi_araddr,
  axi_arlen,
  axi_arsize,
  axi_arburst,
  axi_rvalid,
  axi_rready,
  axi_rid,
  axi_rdata,
  axi_rresp,
  axi_rlast,
  axi_awvalid,
  axi_awready,
  axi_awid,
  axi_awaddr,
  axi_awlen,
  axi_awsize,
  axi_awburst,
  axi_wvalid,
  axi_wready,
  axi_wdata,
  axi_wstrb,
  axi_wlast,
  axi_bvalid,
  axi_bready,
  axi_bid,
  axi_bresp,
  apb_psel,
  apb_penable,
  apb_pwrite,
  apb_paddr,
  apb_pwdata,
  apb_pstrb,
  apb_pprot,
  apb_prdata,
  apb_pready,
  apb_pslverr,
  irq
);
  `include "rsy_params.vh"

  localparam QN = RSY_QUEUES;
  localparam JS = RSY_JOB_SLOTS;
  localparam LV = RSY_LEVELS;

  input wire clk;
  input wire rst_n;

  output wire axi_arvalid;
  input wire axi_arready;
  output wire [RSY_AXI_IDW-1:0] axi_arid;
  output wire [RSY_AXI_AW-1:0] axi_araddr;
  output wire [7:0] axi_arlen;
  output wire [2:0] axi_arsize;
  output wire [1:0] axi_arburst;
  input wire axi_rvalid;
  output wire axi_rready;
  input wire [RSY_AXI_IDW-1:0] axi_rid;
  input wire [RSY_AXI_DW-1:0] axi_rdata;
  input wire [1:0] axi_rresp;
  input wire axi_rlast;
  output wire axi_awvalid;
  input wire axi_awready;
  output wire [RSY_AXI_IDW-1:0] axi_awid;
  output wire [RSY_AXI_AW-1:0] axi_awaddr;
  output wire [7:0] axi_awlen;
  output wire [2:0] axi_awsize;
  output wire [1:0] axi_awburst;
  output wire axi_wvalid;
  input wire axi_wready;
  output wire [RSY_AXI_DW-1:0] axi_wdata;
  output wire [RSY_AXI_SW-1:0] axi_wstrb;
  output wire axi_wlast;
  input wire axi_bvalid;
  output wire axi_bready;
  input wire [RSY_AXI_IDW-1:0] axi_bid;
  input wire [1:0] axi_bresp;

  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [RSY_APB_AW-1:0] apb_paddr;
  input wire [RSY_APB_DW-1:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  output wire [RSY_APB_DW-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;

  output wire [QN-1:0] irq;

  // reset
  wire rst_sync_n;

  // queue configuration from the register bank
  wire [QN-1:0] cand_q_enable;
  wire [QN-1:0] cand_q_drain;
  wire [QN-1:0] cand_q_abort;
  wire [QN-1:0] cand_q_ring_reset;
  wire [QN*RSY_AXI_AW-1:0] cand_q_desc_base;
  wire [QN*RSY_DSIZE_W-1:0] cand_q_desc_size;
  wire [QN*RSY_DPTR_W-1:0] cand_q_desc_tail;
  wire [QN*RSY_QUANTUM_W-1:0] cand_q_quantum;
  wire [QN*RSY_QUOTA_W-1:0] cand_q_quota;
  wire [QN-1:0] cand_q_quota_fits;
  wire [QN-1:0] cand_q_reserve_ok;
  wire [QN-1:0] cand_q_halt;

  // queue status from the scheduler
  wire [QN-1:0] sched_q_idle;
  wire [QN-1:0] sched_q_busy;
  wire [QN-1:0] sched_q_drained;
  wire [QN-1:0] sched_q_abort_done;
  wire [QN-1:0] sched_q_desc_error;

  // descriptor reads
  wire sched_ar_valid;
  wire [RSY_AXI_IDW-1:0] sched_ar_id;
  wire [RSY_AXI_AW-1:0] sched_ar_addr;
  wire [7:0] sched_ar_len;
  wire pref_sched_ar_ready;
  wire rtn_desc_valid;
  wire [RSY_QW-1:0] rtn_desc_queue;
  wire [RSY_AXI_DW-1:0] rtn_desc_data;
  wire rtn_desc_last;
  wire rtn_desc_error;

  // dispatch and job slots
  wire sched_disp_valid;
  wire sched_disp_slot;
  wire [RSY_QW-1:0] sched_disp_queue;
  wire [RSY_QUOTA_W-1:0] sched_disp_quota;
  wire [JS-1:0] sched_slot_valid;
  wire [JS*RSY_QW-1:0] sched_slot_queue;
  wire [JS*RSY_NBINS_W-1:0] sched_slot_nbins;
  wire [JS*RSY_AXI_AW-1:0] sched_slot_addr;
  wire [JS*RSY_WIN_W-1:0] sched_slot_window;
  wire [JS*LV*RSY_THR_W-1:0] sched_slot_thresh;
  wire [JS*RSY_QUOTA_W-1:0] sched_slot_quota;
  wire [JS*RSY_BEAM_W-1:0] sched_slot_beam;
  wire [JS*RSY_DM_W-1:0] sched_slot_dm;
  wire [JS*RSY_JTAG_W-1:0] sched_slot_tag;
  wire [JS*RSY_AXI_AW-1:0] sched_slot_desc_addr;
  wire [JS-1:0] sched_slot_invalid;
  wire [JS-1:0] sched_slot_abort;
  wire [JS-1:0] sched_slot_fail;
  wire [JS-1:0] sched_slot_kill;
  wire [JS-1:0] pref_job_idle;
  wire [JS-1:0] cand_job_done;
  wire [JS-1:0] rtn_fail_set;

  // read tags and landings
  wire pref_tag_valid;
  wire [RSY_TAG_W-1:0] pref_tag_id;
  wire [RSY_LANE_W-1:0] pref_tag_ring;
  wire [RSY_SLOT_W-1:0] pref_tag_slot;
  wire pref_tag_job;
  wire rtn_tag_free_valid;
  wire [RSY_TAG_W-1:0] rtn_tag_free_id;
  wire rtn_land_valid;
  wire [RSY_LANE_W-1:0] rtn_land_ring;
  wire [RSY_SLOT_W-1:0] rtn_land_slot;
  wire rtn_land_job;

  // ring-pair RAM writes
  wire rtn_wr_valid;
  wire [RSY_PAIR_W-1:0] rtn_wr_pair;
  wire [1:0] rtn_wr_bank;
  wire [RSY_RAM_AW-1:0] rtn_wr_addr;
  wire [2*RSY_RAM_DW-1:0] rtn_wr_data;

  // lane reads and ring state
  wire [RSY_H-1:0] lkp_rd_valid;
  wire [RSY_H*RSY_RING_WORD_W-1:0] lkp_rd_word;
  wire [RSY_H-1:0] pref_rd_grant;
  wire [RSY_H-1:0] pref_rd_dvalid;
  wire [RSY_H*RSY_RAM_DW-1:0] pref_rd_data;
  wire [RSY_H*RSY_RING_SLOTS-1:0] pref_ring_alloc;
  wire [RSY_H*RSY_RING_SLOTS-1:0] pref_ring_landed;
  wire [RSY_H*RSY_RING_SLOTS-1:0] pref_ring_first;
  wire [RSY_H*RSY_SLOT_W-1:0] pref_ring_rdptr;
  wire [RSY_H-1:0] lkp_ring_release;

  // datapath
  wire lkp_term_valid;
  wire lkp_term_slot;
  wire [RSY_BIN_W-1:0] lkp_term_bin;
  wire lkp_term_last;
  wire lkp_term_nodata;
  wire [RSY_H*RSY_P_W-1:0] lkp_term_data;
  wire hsum_valid;
  wire hsum_slot;
  wire [RSY_BIN_W-1:0] hsum_bin;
  wire hsum_last;
  wire hsum_nodata;
  wire [LV*RSY_SUM_W-1:0] hsum_sum;
  wire [LV-1:0] peak_valid;
  wire [LV-1:0] peak_slot;
  wire [LV*RSY_BIN_W-1:0] peak_bin;
  wire [LV-1:0] peak_last;
  wire [LV-1:0] peak_nodata;
  wire [LV-1:0] peak_hit;
  wire [LV*RSY_SUM_W-1:0] peak_sum;

  // credit loop and charges
  wire [1:0] cand_credit_return;
  wire lkp_charge_valid;
  wire lkp_charge_slot;
  wire [RSY_CHARGE_W-1:0] lkp_charge_cycles;

  // counter events
  wire pref_count_burst;
  wire rtn_count_beat;
  wire lkp_count_busy;
  wire lkp_count_stall_lane;
  wire lkp_count_stall_credit;

  rsy_reset_sync u_reset_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
  );

  rsy_sched u_sched (
    .clk                 (clk),
    .rst_n               (rst_sync_n),
    .cand_q_enable       (cand_q_enable),
    .cand_q_drain        (cand_q_drain),
    .cand_q_abort        (cand_q_abort),
    .cand_q_ring_reset   (cand_q_ring_reset),
    .cand_q_desc_base    (cand_q_desc_base),
    .cand_q_desc_size    (cand_q_desc_size),
    .cand_q_desc_tail    (cand_q_desc_tail),
    .cand_q_quantum      (cand_q_quantum),
    .cand_q_quota        (cand_q_quota),
    .cand_q_quota_fits   (cand_q_quota_fits),
    .cand_q_reserve_ok   (cand_q_reserve_ok),
    .cand_q_halt         (cand_q_halt),
    .sched_q_idle        (sched_q_idle),
    .sched_q_busy        (sched_q_busy),
    .sched_q_drained     (sched_q_drained),
    .sched_q_abort_done  (sched_q_abort_done),
    .sched_q_desc_error  (sched_q_desc_error),
    .sched_ar_valid      (sched_ar_valid),
    .sched_ar_id         (sched_ar_id),
    .sched_ar_addr       (sched_ar_addr),
    .sched_ar_len        (sched_ar_len),
    .pref_sched_ar_ready (pref_sched_ar_ready),
    .rtn_desc_valid      (rtn_desc_valid),
    .rtn_desc_queue      (rtn_desc_queue),
    .rtn_desc_data       (rtn_desc_data),
    .rtn_desc_last       (rtn_desc_last),
    .rtn_desc_error      (rtn_desc_error),
    .sched_disp_valid    (sched_disp_valid),
    .sched_disp_slot     (sched_disp_slot),
    .sched_disp_queue    (sched_disp_queue),
    .sched_disp_quota    (sched_disp_quota),
    .sched_slot_valid    (sched_slot_valid),
    .sched_slot_queue    (sched_slot_queue),
    .sched_slot_nbins    (sched_slot_nbins),
    .sched_slot_addr     (sched_slot_addr),
    .sched_slot_window   (sched_slot_window),
    .sched_slot_thresh   (sched_slot_thresh),
    .sched_slot_quota    (sched_slot_quota),
    .sched_slot_beam     (sched_slot_beam),
    .sched_slot_dm       (sched_slot_dm),
    .sched_slot_tag      (sched_slot_tag),
    .sched_slot_desc_addr(sched_slot_desc_addr),
    .sched_slot_invalid  (sched_slot_invalid),
    .sched_slot_abort    (sched_slot_abort),
    .sched_slot_fail     (sched_slot_fail),
    .sched_slot_kill     (sched_slot_kill),
    .rtn_fail_set        (rtn_fail_set),
    .pref_job_idle       (pref_job_idle),
    .cand_job_done       (cand_job_done),
    .lkp_charge_valid    (lkp_charge_valid),
    .lkp_charge_slot     (lkp_charge_slot),
    .lkp_charge_cycles   (lkp_charge_cycles)
  );

  rsy_pref u_pref (
    .clk                 (clk),
    .rst_n               (rst_sync_n),
    .sched_disp_valid    (sched_disp_valid),
    .sched_disp_slot     (sched_disp_slot),
    .sched_slot_valid    (sched_slot_valid),
    .sched_slot_nbins    (sched_slot_nbins),
    .sched_slot_addr     (sched_slot_addr),
    .sched_slot_kill     (sched_slot_kill),
    .sched_ar_valid      (sched_ar_valid),
    .sched_ar_id         (sched_ar_id),
    .sched_ar_addr       (sched_ar_addr),
    .sched_ar_len        (sched_ar_len),
    .pref_sched_ar_ready (pref_sched_ar_ready),
    .axi_arvalid         (axi_arvalid),
    .axi_arready         (axi_arready),
    .axi_arid            (axi_arid),
    .axi_araddr          (axi_araddr),
    .axi_arlen           (axi_arlen),
    .axi_arsize          (axi_arsize),
    .axi_arburst         (axi_arburst),
    .pref_tag_valid      (pref_tag_valid),
    .pref_tag_id         (pref_tag_id),
    .pref_tag_ring       (pref_tag_ring),
    .pref_tag_slot       (pref_tag_slot),
    .pref_tag_job        (pref_tag_job),
    .rtn_tag_free_valid  (rtn_tag_free_valid),
    .rtn_tag_free_id     (rtn_tag_free_id),
    .rtn_land_valid      (rtn_land_valid),
    .rtn_land_ring       (rtn_land_ring),
    .rtn_land_slot       (rtn_land_slot),
    .rtn_land_job        (rtn_land_job),
    .rtn_wr_valid        (rtn_wr_valid),
    .rtn_wr_pair         (rtn_wr_pair),
    .rtn_wr_bank         (rtn_wr_bank),
    .rtn_wr_addr         (rtn_wr_addr),
    .rtn_wr_data         (rtn_wr_data),
    .lkp_rd_valid        (lkp_rd_valid),
    .lkp_rd_word         (lkp_rd_word),
    .pref_rd_grant       (pref_rd_grant),
    .pref_rd_dvalid      (pref_rd_dvalid),
    .pref_rd_data        (pref_rd_data),
    .pref_ring_alloc     (pref_ring_alloc),
    .pref_ring_landed    (pref_ring_landed),
    .pref_ring_first     (pref_ring_first),
    .pref_ring_rdptr     (pref_ring_rdptr),
    .lkp_ring_release    (lkp_ring_release),
    .pref_job_idle       (pref_job_idle),
    .pref_count_burst    (pref_count_burst)
  );

  rsy_rtn u_rtn (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .axi_rvalid        (axi_rvalid),
    .axi_rready        (axi_rready),
    .axi_rid           (axi_rid),
    .axi_rdata         (axi_rdata),
    .axi_rresp         (axi_rresp),
    .axi_rlast         (axi_rlast),
    .pref_tag_valid    (pref_tag_valid),
    .pref_tag_id       (pref_tag_id),
    .pref_tag_ring     (pref_tag_ring),
    .pref_tag_slot     (pref_tag_slot),
    .pref_tag_job      (pref_tag_job),
    .rtn_tag_free_valid(rtn_tag_free_valid),
    .rtn_tag_free_id   (rtn_tag_free_id),
    .rtn_land_valid    (rtn_land_valid),
    .rtn_land_ring     (rtn_land_ring),
    .rtn_land_slot     (rtn_land_slot),
    .rtn_land_job      (rtn_land_job),
    .rtn_wr_valid      (rtn_wr_valid),
    .rtn_wr_pair       (rtn_wr_pair),
    .rtn_wr_bank       (rtn_wr_bank),
    .rtn_wr_addr       (rtn_wr_addr),
    .rtn_wr_data       (rtn_wr_data),
    .rtn_desc_valid    (rtn_desc_valid),
    .rtn_desc_queue    (rtn_desc_queue),
    .rtn_desc_data     (rtn_desc_data),
    .rtn_desc_last     (rtn_desc_last),
    .rtn_desc_error    (rtn_desc_error),
    .sched_slot_kill   (sched_slot_kill),
    .rtn_fail_set      (rtn_fail_set),
    .rtn_count_beat    (rtn_count_beat)
  );

  rsy_lookup u_lookup (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .sched_slot_valid      (sched_slot_valid),
    .sched_slot_nbins      (sched_slot_nbins),
    .sched_slot_kill       (sched_slot_kill),
    .pref_ring_alloc       (pref_ring_alloc),
    .pref_ring_landed      (pref_ring_landed),
    .pref_ring_first       (pref_ring_first),
    .pref_ring_rdptr       (pref_ring_rdptr),
    .lkp_ring_release      (lkp_ring_release),
    .lkp_rd_valid          (lkp_rd_valid),
    .lkp_rd_word           (lkp_rd_word),
    .pref_rd_grant         (pref_rd_grant),
    .pref_rd_dvalid        (pref_rd_dvalid),
    .pref_rd_data          (pref_rd_data),
    .cand_credit_return    (cand_credit_return),
    .lkp_term_valid        (lkp_term_valid),
    .lkp_term_slot         (lkp_term_slot),
    .lkp_term_bin          (lkp_term_bin),
    .lkp_term_last         (lkp_term_last),
    .lkp_term_nodata       (lkp_term_nodata),
    .lkp_term_data         (lkp_term_data),
    .lkp_charge_valid      (lkp_charge_valid),
    .lkp_charge_slot       (lkp_charge_slot),
    .lkp_charge_cycles     (lkp_charge_cycles),
    .lkp_count_busy        (lkp_count_busy),
    .lkp_count_stall_lane  (lkp_count_stall_lane),
    .lkp_count_stall_credit(lkp_count_stall_credit)
  );

  rsy_hsum u_hsum (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .lkp_term_valid (lkp_term_valid),
    .lkp_term_slot  (lkp_term_slot),
    .lkp_term_bin   (lkp_term_bin),
    .lkp_term_last  (lkp_term_last),
    .lkp_term_nodata(lkp_term_nodata),
    .lkp_term_data  (lkp_term_data),
    .hsum_valid     (hsum_valid),
    .hsum_slot      (hsum_slot),
    .hsum_bin       (hsum_bin),
    .hsum_last      (hsum_last),
    .hsum_nodata    (hsum_nodata),
    .hsum_sum       (hsum_sum)
  );

  // one threshold and peak unit per level
  genvar level;
  generate
    for (level = 0; level < LV; level = level + 1) begin : g_peak
      wire [JS*RSY_THR_W-1:0] peak_thresh;

      assign peak_thresh = {
        sched_slot_thresh[(LV+level)*RSY_THR_W+:RSY_THR_W],
        sched_slot_thresh[level*RSY_THR_W+:RSY_THR_W]
      };

      rsy_peak u_peak (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .hsum_valid       (hsum_valid),
        .hsum_slot        (hsum_slot),
        .hsum_bin         (hsum_bin),
        .hsum_last        (hsum_last),
        .hsum_nodata      (hsum_nodata),
        .hsum_sum         (hsum_sum[level*RSY_SUM_W+:RSY_SUM_W]),
        .sched_slot_thresh(peak_thresh),
        .sched_slot_window(sched_slot_window),
        .peak_valid       (peak_valid[level]),
        .peak_slot        (peak_slot[level]),
        .peak_bin         (peak_bin[level*RSY_BIN_W+:RSY_BIN_W]),
        .peak_last        (peak_last[level]),
        .peak_nodata      (peak_nodata[level]),
        .peak_hit         (peak_hit[level]),
        .peak_sum         (peak_sum[level*RSY_SUM_W+:RSY_SUM_W])
      );
    end
  endgenerate

  rsy_cand u_cand (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .apb_psel              (apb_psel),
    .apb_penable           (apb_penable),
    .apb_pwrite            (apb_pwrite),
    .apb_paddr             (apb_paddr),
    .apb_pwdata            (apb_pwdata),
    .apb_pstrb             (apb_pstrb),
    .apb_pprot             (apb_pprot),
    .apb_prdata            (apb_prdata),
    .apb_pready            (apb_pready),
    .apb_pslverr           (apb_pslverr),
    .axi_awvalid           (axi_awvalid),
    .axi_awready           (axi_awready),
    .axi_awid              (axi_awid),
    .axi_awaddr            (axi_awaddr),
    .axi_awlen             (axi_awlen),
    .axi_awsize            (axi_awsize),
    .axi_awburst           (axi_awburst),
    .axi_wvalid            (axi_wvalid),
    .axi_wready            (axi_wready),
    .axi_wdata             (axi_wdata),
    .axi_wstrb             (axi_wstrb),
    .axi_wlast             (axi_wlast),
    .axi_bvalid            (axi_bvalid),
    .axi_bready            (axi_bready),
    .axi_bid               (axi_bid),
    .axi_bresp             (axi_bresp),
    .peak_valid            (peak_valid[0]),
    .peak_slot             (peak_slot[0]),
    .peak_bin              (peak_bin[RSY_BIN_W-1:0]),
    .peak_last             (peak_last[0]),
    .peak_nodata           (peak_nodata[0]),
    .peak_hit              (peak_hit),
    .peak_sum              (peak_sum),
    .sched_disp_valid      (sched_disp_valid),
    .sched_disp_slot       (sched_disp_slot),
    .sched_disp_queue      (sched_disp_queue),
    .sched_disp_quota      (sched_disp_quota),
    .sched_slot_valid      (sched_slot_valid),
    .sched_slot_queue      (sched_slot_queue),
    .sched_slot_quota      (sched_slot_quota),
    .sched_slot_beam       (sched_slot_beam),
    .sched_slot_dm         (sched_slot_dm),
    .sched_slot_tag        (sched_slot_tag),
    .sched_slot_desc_addr  (sched_slot_desc_addr),
    .sched_slot_invalid    (sched_slot_invalid),
    .sched_slot_abort      (sched_slot_abort),
    .sched_slot_fail       (sched_slot_fail),
    .sched_slot_kill       (sched_slot_kill),
    .cand_credit_return    (cand_credit_return),
    .cand_job_done         (cand_job_done),
    .lkp_charge_valid      (lkp_charge_valid),
    .lkp_charge_slot       (lkp_charge_slot),
    .lkp_charge_cycles     (lkp_charge_cycles),
    .cand_q_enable         (cand_q_enable),
    .cand_q_drain          (cand_q_drain),
    .cand_q_abort          (cand_q_abort),
    .cand_q_ring_reset     (cand_q_ring_reset),
    .cand_q_desc_base      (cand_q_desc_base),
    .cand_q_desc_size      (cand_q_desc_size),
    .cand_q_desc_tail      (cand_q_desc_tail),
    .cand_q_quantum        (cand_q_quantum),
    .cand_q_quota          (cand_q_quota),
    .cand_q_quota_fits     (cand_q_quota_fits),
    .cand_q_reserve_ok     (cand_q_reserve_ok),
    .cand_q_halt           (cand_q_halt),
    .sched_q_idle          (sched_q_idle),
    .sched_q_busy          (sched_q_busy),
    .sched_q_drained       (sched_q_drained),
    .sched_q_abort_done    (sched_q_abort_done),
    .sched_q_desc_error    (sched_q_desc_error),
    .pref_count_burst      (pref_count_burst),
    .rtn_count_beat        (rtn_count_beat),
    .lkp_count_busy        (lkp_count_busy),
    .lkp_count_stall_lane  (lkp_count_stall_lane),
    .lkp_count_stall_credit(lkp_count_stall_credit),
    .irq                   (irq)
  );

endmodule

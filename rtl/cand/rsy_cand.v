module rsy_cand (
  clk,
  rst_n,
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
  peak_valid,
  peak_slot,
  peak_bin,
  peak_last,
  peak_nodata,
  peak_hit,
  peak_sum,
  sched_disp_valid,
  sched_disp_slot,
  sched_disp_queue,
  sched_disp_quota,
  sched_slot_valid,
  sched_slot_queue,
  sched_slot_quota,
  sched_slot_beam,
  sched_slot_dm,
  sched_slot_tag,
  sched_slot_desc_addr,
  sched_slot_invalid,
  sched_slot_abort,
  sched_slot_fail,
  sched_slot_kill,
  cand_credit_return,
  cand_job_done,
  lkp_charge_valid,
  lkp_charge_slot,
  lkp_charge_cycles,
  cand_q_enable,
  cand_q_drain,
  cand_q_abort,
  cand_q_ring_reset,
  cand_q_desc_base,
  cand_q_desc_size,
  cand_q_desc_tail,
  cand_q_quantum,
  cand_q_quota,
  cand_q_quota_fits,
  cand_q_reserve_ok,
  cand_q_halt,
  sched_q_idle,
  sched_q_busy,
  sched_q_drained,
  sched_q_abort_done,
  sched_q_desc_error,
  pref_count_burst,
  rtn_count_beat,
  lkp_count_busy,
  lkp_count_stall_lane,
  lkp_count_stall_credit,
  irq
);
  `include "rsy_params.vh"

  localparam QN = RSY_QUEUES;
  localparam JS = RSY_JOB_SLOTS;
  localparam LV = RSY_LEVELS;
  localparam CW = 3;
  localparam ENTRY_W = 1 + RSY_BIN_W + LV + LV * RSY_SUM_W + 1;
  localparam BEAT_W = RSY_AXI_DW + RSY_AXI_SW;
  localparam BURST_W = RSY_AXI_AW + 4 + RSY_QW + 1 + 1 + 1;
  localparam BURST_DEPTH = 8;
  localparam [7:0] BEAT_LIMIT = 8'd58;
  localparam [3:0] BURST_LIMIT = 4'd2;
  localparam [3:0] BURST_ROOM = 4'd6;

  input wire clk;
  input wire rst_n;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [RSY_APB_AW-1:0] apb_paddr;
  input wire [RSY_APB_DW-1:0] apb_pwdata;
  // every write takes the whole register, so strobes and protection are not used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [3:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [RSY_APB_DW-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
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
  input wire peak_valid;
  input wire peak_slot;
  input wire [RSY_BIN_W-1:0] peak_bin;
  input wire peak_last;
  input wire peak_nodata;
  input wire [LV-1:0] peak_hit;
  input wire [LV*RSY_SUM_W-1:0] peak_sum;
  input wire sched_disp_valid;
  input wire sched_disp_slot;
  input wire [RSY_QW-1:0] sched_disp_queue;
  input wire [RSY_QUOTA_W-1:0] sched_disp_quota;
  // the reservation is taken from the dispatch, so the slot copies are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [JS-1:0] sched_slot_valid;
  input wire [JS*RSY_QUOTA_W-1:0] sched_slot_quota;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [JS*RSY_QW-1:0] sched_slot_queue;
  input wire [JS*RSY_BEAM_W-1:0] sched_slot_beam;
  input wire [JS*RSY_DM_W-1:0] sched_slot_dm;
  input wire [JS*RSY_JTAG_W-1:0] sched_slot_tag;
  input wire [JS*RSY_AXI_AW-1:0] sched_slot_desc_addr;
  input wire [JS-1:0] sched_slot_invalid;
  input wire [JS-1:0] sched_slot_abort;
  input wire [JS-1:0] sched_slot_fail;
  input wire [JS-1:0] sched_slot_kill;
  output wire [1:0] cand_credit_return;
  output wire [JS-1:0] cand_job_done;
  input wire lkp_charge_valid;
  input wire lkp_charge_slot;
  input wire [RSY_CHARGE_W-1:0] lkp_charge_cycles;
  output wire [QN-1:0] cand_q_enable;
  output wire [QN-1:0] cand_q_drain;
  output wire [QN-1:0] cand_q_abort;
  output wire [QN-1:0] cand_q_ring_reset;
  output wire [QN*RSY_AXI_AW-1:0] cand_q_desc_base;
  output wire [QN*RSY_DSIZE_W-1:0] cand_q_desc_size;
  output wire [QN*RSY_DPTR_W-1:0] cand_q_desc_tail;
  output wire [QN*RSY_QUANTUM_W-1:0] cand_q_quantum;
  output wire [QN*RSY_QUOTA_W-1:0] cand_q_quota;
  output wire [QN-1:0] cand_q_quota_fits;
  output wire [QN-1:0] cand_q_reserve_ok;
  output wire [QN-1:0] cand_q_halt;
  input wire [QN-1:0] sched_q_idle;
  input wire [QN-1:0] sched_q_busy;
  input wire [QN-1:0] sched_q_drained;
  input wire [QN-1:0] sched_q_abort_done;
  input wire [QN-1:0] sched_q_desc_error;
  input wire pref_count_burst;
  input wire rtn_count_beat;
  input wire lkp_count_busy;
  input wire lkp_count_stall_lane;
  input wire lkp_count_stall_credit;
  output wire [QN-1:0] irq;

  // register bank links
  wire [QN*RSY_AXI_AW-1:0] regs_q_cand_base;
  wire [QN*RSY_CSIZE_W-1:0] regs_q_cand_size;
  wire [QN*RSY_CPTR_W-1:0] regs_q_cand_head;
  wire [QN*RSY_CPTR_W-1:0] regs_q_cand_tail;
  wire [QN-1:0] regs_q_cand_reset;
  wire [QN*RSY_QUOTA_W-1:0] regs_q_quota_interval;
  wire [31:0] regs_interval;
  wire regs_interval_restart;

  // filter outputs
  wire filt_push_valid;
  wire [ENTRY_W-1:0] filt_push_data;
  wire filt_credit;
  wire filt_count_valid;
  wire [RSY_QW-1:0] filt_count_queue;
  wire filt_count_bin;
  wire [CW-1:0] filt_count_accept;
  wire [CW-1:0] filt_count_drop_spectrum;
  wire [CW-1:0] filt_count_drop_interval;
  wire [JS*32-1:0] filt_job_records;
  wire [JS*32-1:0] filt_job_drop_spectrum;
  wire [JS*32-1:0] filt_job_drop_interval;
  wire [JS*32-1:0] filt_job_bins;

  // candidate fifo
  wire entry_valid;
  wire [ENTRY_W-1:0] entry_data;
  wire entry_pop;
  // fifo levels read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] entry_count;
  wire burst_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // packer and write path
  reg pack_enable_q;
  wire burst_room;
  wire pack_beat_valid;
  wire [BEAT_W-1:0] pack_beat_data;
  wire pack_burst_valid;
  wire [BURST_W-1:0] pack_burst_data;
  wire [JS*RSY_CPTR_W-1:0] pack_job_first;
  wire beat_valid;
  wire [BEAT_W-1:0] beat_data;
  wire beat_pop;
  wire [7:0] beat_count;
  wire burst_valid;
  wire [BURST_W-1:0] burst_data;
  wire burst_pop;
  wire [3:0] burst_count;

  // completion events
  wire cmpl_valid;
  wire cmpl_slot;
  wire [RSY_QW-1:0] cmpl_queue;
  wire [QN-1:0] cmpl_select;
  wire [31:0] cmpl_records;
  wire cmpl_read_error;
  wire cmpl_halt;
  wire wr_error_valid;
  wire [RSY_QW-1:0] wr_error_queue;

  rsy_regs u_regs (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .apb_psel                (apb_psel),
    .apb_penable             (apb_penable),
    .apb_pwrite              (apb_pwrite),
    .apb_paddr               (apb_paddr),
    .apb_pwdata              (apb_pwdata),
    .apb_prdata              (apb_prdata),
    .apb_pready              (apb_pready),
    .apb_pslverr             (apb_pslverr),
    .sched_q_idle            (sched_q_idle),
    .sched_q_busy            (sched_q_busy),
    .sched_q_drained         (sched_q_drained),
    .sched_q_abort_done      (sched_q_abort_done),
    .sched_q_desc_error      (sched_q_desc_error),
    .pref_count_burst        (pref_count_burst),
    .rtn_count_beat          (rtn_count_beat),
    .lkp_count_busy          (lkp_count_busy),
    .lkp_count_stall_lane    (lkp_count_stall_lane),
    .lkp_count_stall_credit  (lkp_count_stall_credit),
    .filt_count_valid        (filt_count_valid),
    .filt_count_queue        (filt_count_queue),
    .filt_count_bin          (filt_count_bin),
    .filt_count_accept       (filt_count_accept),
    .filt_count_drop_spectrum(filt_count_drop_spectrum),
    .filt_count_drop_interval(filt_count_drop_interval),
    .wr_error_valid          (wr_error_valid),
    .wr_error_queue          (wr_error_queue),
    .cmpl_valid              (cmpl_valid),
    .cmpl_queue              (cmpl_queue),
    .cmpl_select             (cmpl_select),
    .cmpl_records            (cmpl_records),
    .cmpl_read_error         (cmpl_read_error),
    .cmpl_halt               (cmpl_halt),
    .cand_q_enable           (cand_q_enable),
    .cand_q_drain            (cand_q_drain),
    .cand_q_abort            (cand_q_abort),
    .cand_q_ring_reset       (cand_q_ring_reset),
    .cand_q_desc_base        (cand_q_desc_base),
    .cand_q_desc_size        (cand_q_desc_size),
    .cand_q_desc_tail        (cand_q_desc_tail),
    .cand_q_quantum          (cand_q_quantum),
    .cand_q_quota            (cand_q_quota),
    .cand_q_halt             (cand_q_halt),
    .regs_q_cand_base        (regs_q_cand_base),
    .regs_q_cand_size        (regs_q_cand_size),
    .regs_q_cand_head        (regs_q_cand_head),
    .regs_q_cand_tail        (regs_q_cand_tail),
    .regs_q_cand_reset       (regs_q_cand_reset),
    .regs_q_quota_interval   (regs_q_quota_interval),
    .regs_interval           (regs_interval),
    .regs_interval_restart   (regs_interval_restart),
    .irq                     (irq)
  );

  rsy_cand_filter u_filter (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .peak_valid              (peak_valid),
    .peak_slot               (peak_slot),
    .peak_bin                (peak_bin),
    .peak_last               (peak_last),
    .peak_nodata             (peak_nodata),
    .peak_hit                (peak_hit),
    .peak_sum                (peak_sum),
    .sched_disp_valid        (sched_disp_valid),
    .sched_disp_slot         (sched_disp_slot),
    .sched_disp_quota        (sched_disp_quota),
    .sched_slot_queue        (sched_slot_queue),
    .sched_slot_kill         (sched_slot_kill),
    .regs_q_quota_interval   (regs_q_quota_interval),
    .regs_interval           (regs_interval),
    .regs_interval_restart   (regs_interval_restart),
    .filt_push_valid         (filt_push_valid),
    .filt_push_data          (filt_push_data),
    .filt_credit             (filt_credit),
    .filt_count_valid        (filt_count_valid),
    .filt_count_queue        (filt_count_queue),
    .filt_count_bin          (filt_count_bin),
    .filt_count_accept       (filt_count_accept),
    .filt_count_drop_spectrum(filt_count_drop_spectrum),
    .filt_count_drop_interval(filt_count_drop_interval),
    .filt_job_records        (filt_job_records),
    .filt_job_drop_spectrum  (filt_job_drop_spectrum),
    .filt_job_drop_interval  (filt_job_drop_interval),
    .filt_job_bins           (filt_job_bins)
  );

  rsy_cand_buffer #(
    .WIDTH(ENTRY_W),
    .AW   (6)
  ) u_entries (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (filt_push_valid),
    .in_data  (filt_push_data),
    .out_valid(entry_valid),
    .out_ready(entry_pop),
    .out_data (entry_data),
    .count    (entry_count)
  );

  // credit return
  reg [1:0] credit_return_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_return_q <= 2'd0;
    end else begin
      credit_return_q <= {1'b0, filt_credit} + {1'b0, entry_pop};
    end
  end
  assign cand_credit_return = credit_return_q;

  // the packer runs four stages ahead of the buffers it fills, counting this flop
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_enable_q <= 1'b0;
    end else begin
      pack_enable_q <= (beat_count <= BEAT_LIMIT) && (burst_count <= BURST_LIMIT);
    end
  end

  assign burst_room = (burst_count <= BURST_ROOM);

  rsy_cand_pack u_pack (
    .clk              (clk),
    .rst_n            (rst_n),
    .entry_valid      (entry_valid),
    .entry_data       (entry_data),
    .entry_pop        (entry_pop),
    .pack_enable      (pack_enable_q),
    .burst_room       (burst_room),
    .sched_disp_valid (sched_disp_valid),
    .sched_disp_slot  (sched_disp_slot),
    .sched_slot_queue (sched_slot_queue),
    .sched_slot_beam  (sched_slot_beam),
    .sched_slot_dm    (sched_slot_dm),
    .regs_q_cand_base (regs_q_cand_base),
    .regs_q_cand_size (regs_q_cand_size),
    .regs_q_cand_reset(regs_q_cand_reset),
    .pack_beat_valid  (pack_beat_valid),
    .pack_beat_data   (pack_beat_data),
    .pack_burst_valid (pack_burst_valid),
    .pack_burst_data  (pack_burst_data),
    .pack_job_first   (pack_job_first)
  );

  rsy_cand_buffer #(
    .WIDTH(BEAT_W),
    .AW   (6)
  ) u_beats (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (pack_beat_valid),
    .in_data  (pack_beat_data),
    .out_valid(beat_valid),
    .out_ready(beat_pop),
    .out_data (beat_data),
    .count    (beat_count)
  );

  rsy_fifo #(
    .WIDTH(BURST_W),
    .DEPTH(BURST_DEPTH),
    .AW   (3)
  ) u_bursts (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (pack_burst_valid),
    .in_ready (burst_in_ready),
    .in_data  (pack_burst_data),
    .out_valid(burst_valid),
    .out_ready(burst_pop),
    .out_data (burst_data),
    .count    (burst_count)
  );

  rsy_cand_axi u_axi (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .burst_valid           (burst_valid),
    .burst_data            (burst_data),
    .burst_pop             (burst_pop),
    .beat_valid            (beat_valid),
    .beat_data             (beat_data),
    .beat_pop              (beat_pop),
    .sched_disp_valid      (sched_disp_valid),
    .sched_disp_slot       (sched_disp_slot),
    .sched_slot_queue      (sched_slot_queue),
    .sched_slot_tag        (sched_slot_tag),
    .sched_slot_desc_addr  (sched_slot_desc_addr),
    .sched_slot_invalid    (sched_slot_invalid),
    .sched_slot_abort      (sched_slot_abort),
    .sched_slot_fail       (sched_slot_fail),
    .filt_job_records      (filt_job_records),
    .filt_job_drop_spectrum(filt_job_drop_spectrum),
    .filt_job_drop_interval(filt_job_drop_interval),
    .filt_job_bins         (filt_job_bins),
    .pack_job_first        (pack_job_first),
    .lkp_charge_valid      (lkp_charge_valid),
    .lkp_charge_slot       (lkp_charge_slot),
    .lkp_charge_cycles     (lkp_charge_cycles),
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
    .cand_job_done         (cand_job_done),
    .cmpl_valid            (cmpl_valid),
    .cmpl_slot             (cmpl_slot),
    .cmpl_queue            (cmpl_queue),
    .cmpl_select           (cmpl_select),
    .cmpl_records          (cmpl_records),
    .cmpl_read_error       (cmpl_read_error),
    .cmpl_halt             (cmpl_halt),
    .wr_error_valid        (wr_error_valid),
    .wr_error_queue        (wr_error_queue)
  );

  rsy_cand_credit u_credit (
    .clk              (clk),
    .rst_n            (rst_n),
    .sched_disp_valid (sched_disp_valid),
    .sched_disp_slot  (sched_disp_slot),
    .sched_disp_queue (sched_disp_queue),
    .sched_disp_quota (sched_disp_quota),
    .cmpl_valid       (cmpl_valid),
    .cmpl_slot        (cmpl_slot),
    .cmpl_queue       (cmpl_queue),
    .cand_q_quota     (cand_q_quota),
    .regs_q_cand_size (regs_q_cand_size),
    .regs_q_cand_head (regs_q_cand_head),
    .regs_q_cand_tail (regs_q_cand_tail),
    .cand_q_reserve_ok(cand_q_reserve_ok),
    .cand_q_quota_fits(cand_q_quota_fits)
  );

endmodule

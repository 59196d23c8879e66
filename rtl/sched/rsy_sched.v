module rsy_sched (
  clk,
  rst_n,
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
  sched_ar_valid,
  sched_ar_id,
  sched_ar_addr,
  sched_ar_len,
  pref_sched_ar_ready,
  rtn_desc_valid,
  rtn_desc_queue,
  rtn_desc_data,
  rtn_desc_last,
  rtn_desc_error,
  sched_disp_valid,
  sched_disp_slot,
  sched_disp_queue,
  sched_disp_quota,
  sched_slot_valid,
  sched_slot_queue,
  sched_slot_nbins,
  sched_slot_addr,
  sched_slot_window,
  sched_slot_thresh,
  sched_slot_quota,
  sched_slot_beam,
  sched_slot_dm,
  sched_slot_tag,
  sched_slot_desc_addr,
  sched_slot_invalid,
  sched_slot_abort,
  sched_slot_fail,
  sched_slot_kill,
  rtn_fail_set,
  pref_job_idle,
  cand_job_done,
  lkp_charge_valid,
  lkp_charge_slot,
  lkp_charge_cycles
);
  `include "rsy_params.vh"

  localparam QN = RSY_QUEUES;
  localparam QW = RSY_QW;
  localparam JS = RSY_JOB_SLOTS;
  localparam LV = RSY_LEVELS;
  localparam AW = RSY_AXI_AW;
  localparam NW = RSY_NBINS_W;
  localparam TW = LV * RSY_THR_W;

  input wire clk;
  input wire rst_n;

  input wire [QN-1:0] cand_q_enable;
  input wire [QN-1:0] cand_q_drain;
  input wire [QN-1:0] cand_q_abort;
  input wire [QN-1:0] cand_q_ring_reset;
  input wire [QN*AW-1:0] cand_q_desc_base;
  input wire [QN*RSY_DSIZE_W-1:0] cand_q_desc_size;
  input wire [QN*RSY_DPTR_W-1:0] cand_q_desc_tail;
  input wire [QN*RSY_QUANTUM_W-1:0] cand_q_quantum;
  input wire [QN*RSY_QUOTA_W-1:0] cand_q_quota;
  input wire [QN-1:0] cand_q_quota_fits;
  input wire [QN-1:0] cand_q_reserve_ok;
  input wire [QN-1:0] cand_q_halt;

  output wire [QN-1:0] sched_q_idle;
  output wire [QN-1:0] sched_q_busy;
  output wire [QN-1:0] sched_q_drained;
  output wire [QN-1:0] sched_q_abort_done;
  output wire [QN-1:0] sched_q_desc_error;

  output wire sched_ar_valid;
  output wire [RSY_AXI_IDW-1:0] sched_ar_id;
  output wire [AW-1:0] sched_ar_addr;
  output wire [7:0] sched_ar_len;
  input wire pref_sched_ar_ready;

  input wire rtn_desc_valid;
  input wire [QW-1:0] rtn_desc_queue;
  input wire [RSY_AXI_DW-1:0] rtn_desc_data;
  input wire rtn_desc_last;
  input wire rtn_desc_error;

  output wire sched_disp_valid;
  output wire sched_disp_slot;
  output wire [QW-1:0] sched_disp_queue;
  output wire [RSY_QUOTA_W-1:0] sched_disp_quota;
  output wire [JS-1:0] sched_slot_valid;
  output wire [JS*QW-1:0] sched_slot_queue;
  output wire [JS*NW-1:0] sched_slot_nbins;
  output wire [JS*AW-1:0] sched_slot_addr;
  output wire [JS*RSY_WIN_W-1:0] sched_slot_window;
  output wire [JS*TW-1:0] sched_slot_thresh;
  output wire [JS*RSY_QUOTA_W-1:0] sched_slot_quota;
  output wire [JS*RSY_BEAM_W-1:0] sched_slot_beam;
  output wire [JS*RSY_DM_W-1:0] sched_slot_dm;
  output wire [JS*RSY_JTAG_W-1:0] sched_slot_tag;
  output wire [JS*AW-1:0] sched_slot_desc_addr;
  output wire [JS-1:0] sched_slot_invalid;
  output wire [JS-1:0] sched_slot_abort;
  output wire [JS-1:0] sched_slot_fail;
  output wire [JS-1:0] sched_slot_kill;
  input wire [JS-1:0] rtn_fail_set;
  input wire [JS-1:0] pref_job_idle;
  input wire [JS-1:0] cand_job_done;
  input wire lkp_charge_valid;
  input wire lkp_charge_slot;
  input wire [RSY_CHARGE_W-1:0] lkp_charge_cycles;

  // fetch side
  wire [QN-1:0] q_held;
  wire [QN-1:0] q_outstanding;
  wire [QN-1:0] q_ring_empty;
  wire [QN-1:0] q_desc_halt;
  wire [QN-1:0] q_struct_ok;
  wire [QN*AW-1:0] q_addr;
  wire [QN*NW-1:0] q_nbins;
  wire [QN-1:0] q_nbins_write;
  wire [NW-1:0] first_nbins;
  wire [QN*RSY_WIN_W-1:0] q_window;
  wire [QN*RSY_BEAM_W-1:0] q_beam;
  wire [QN*RSY_DM_W-1:0] q_dm;
  wire [QN*RSY_JTAG_W-1:0] q_tag;
  wire [QN*TW-1:0] q_thresh;
  wire [QN*AW-1:0] q_desc_addr;

  // scheduler side
  wire visit_valid;
  wire [QN-1:0] visit_select;
  wire visit_take;
  wire visit_invalid;
  wire disp_commit;
  wire disp_cancel;
  wire [QW-1:0] disp_queue;
  wire [QN-1:0] disp_select;

  // the pointers and deficits are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QN*RSY_DPTR_W-1:0] q_fetch_ptr;
  wire [QN*RSY_DEFICIT_W-1:0] q_deficit;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [QN-1:0] abort_pending_q;
  reg turn_q;
  wire [JS-1:0] slot_valid;
  wire slot_free;
  wire [QN-1:0] q_commit;
  wire [QN-1:0] q_halt_any;
  wire [QW-1:0] charge_queue;

  assign slot_free = !slot_valid[turn_q];
  assign q_commit = disp_commit ? disp_select : {QN{1'b0}};
  assign q_halt_any = cand_q_halt | q_desc_halt;
  assign charge_queue = sched_slot_queue[lkp_charge_slot*QW+:QW];

  rsy_sched_fetch u_fetch (
    .clk                (clk),
    .rst_n              (rst_n),
    .q_enable           (cand_q_enable),
    .q_abort            (cand_q_abort),
    .q_abort_pending    (abort_pending_q),
    .q_ring_reset       (cand_q_ring_reset),
    .q_halt             (cand_q_halt),
    .q_desc_base        (cand_q_desc_base),
    .q_desc_size        (cand_q_desc_size),
    .q_desc_tail        (cand_q_desc_tail),
    .q_commit           (q_commit),
    .sched_ar_valid     (sched_ar_valid),
    .sched_ar_id        (sched_ar_id),
    .sched_ar_addr      (sched_ar_addr),
    .sched_ar_len       (sched_ar_len),
    .pref_sched_ar_ready(pref_sched_ar_ready),
    .rtn_desc_valid     (rtn_desc_valid),
    .rtn_desc_queue     (rtn_desc_queue),
    .rtn_desc_data      (rtn_desc_data),
    .rtn_desc_last      (rtn_desc_last),
    .rtn_desc_error     (rtn_desc_error),
    .q_held             (q_held),
    .q_outstanding      (q_outstanding),
    .q_ring_empty       (q_ring_empty),
    .q_desc_halt        (q_desc_halt),
    .q_desc_error       (sched_q_desc_error),
    .q_fetch_ptr        (q_fetch_ptr),
    .q_struct_ok        (q_struct_ok),
    .q_addr             (q_addr),
    .q_nbins            (q_nbins),
    .q_nbins_write      (q_nbins_write),
    .first_nbins        (first_nbins),
    .q_window           (q_window),
    .q_beam             (q_beam),
    .q_dm               (q_dm),
    .q_tag              (q_tag),
    .q_thresh           (q_thresh),
    .q_desc_addr        (q_desc_addr)
  );

  rsy_sched_drr u_drr (
    .clk            (clk),
    .rst_n          (rst_n),
    .q_enable       (cand_q_enable),
    .q_drain        (cand_q_drain),
    .q_halt         (q_halt_any),
    .q_abort        (cand_q_abort),
    .q_abort_pending(abort_pending_q),
    .q_ring_reset   (cand_q_ring_reset),
    .q_held         (q_held),
    .q_outstanding  (q_outstanding),
    .q_ring_empty   (q_ring_empty),
    .q_struct_ok    (q_struct_ok),
    .q_nbins        (q_nbins),
    .q_nbins_write  (q_nbins_write),
    .first_nbins    (first_nbins),
    .q_quantum      (cand_q_quantum),
    .q_quota_fits   (cand_q_quota_fits),
    .q_reserve_ok   (cand_q_reserve_ok),
    .slot_free      (slot_free),
    .charge_valid   (lkp_charge_valid),
    .charge_queue   (charge_queue),
    .charge_cycles  (lkp_charge_cycles),
    .visit_valid    (visit_valid),
    .visit_select   (visit_select),
    .visit_take     (visit_take),
    .visit_invalid  (visit_invalid),
    .disp_commit    (disp_commit),
    .disp_cancel    (disp_cancel),
    .disp_queue     (disp_queue),
    .disp_select    (disp_select),
    .q_deficit      (q_deficit)
  );

  // held descriptor of the visited queue
  reg [AW-1:0] pick_addr;
  reg [NW-1:0] pick_nbins;
  reg [RSY_WIN_W-1:0] pick_window;
  reg [TW-1:0] pick_thresh;
  reg [RSY_QUOTA_W-1:0] pick_quota;
  reg [RSY_BEAM_W-1:0] pick_beam;
  reg [RSY_DM_W-1:0] pick_dm;
  reg [RSY_JTAG_W-1:0] pick_tag;
  reg [AW-1:0] pick_desc_addr;
  reg [QW-1:0] pick_queue;
  reg pick_held;
  integer queue;

  always @(*) begin
    pick_addr = {AW{1'b0}};
    pick_nbins = {NW{1'b0}};
    pick_window = {RSY_WIN_W{1'b0}};
    pick_thresh = {TW{1'b0}};
    pick_quota = {RSY_QUOTA_W{1'b0}};
    pick_beam = {RSY_BEAM_W{1'b0}};
    pick_dm = {RSY_DM_W{1'b0}};
    pick_tag = {RSY_JTAG_W{1'b0}};
    pick_desc_addr = {AW{1'b0}};
    pick_queue = {QW{1'b0}};
    for (queue = 0; queue < QN; queue = queue + 1) begin
      if (visit_select[queue]) begin
        pick_addr = pick_addr | q_addr[queue*AW+:AW];
        pick_nbins = pick_nbins | q_nbins[queue*NW+:NW];
        pick_window = pick_window | q_window[queue*RSY_WIN_W+:RSY_WIN_W];
        pick_thresh = pick_thresh | q_thresh[queue*TW+:TW];
        pick_quota = pick_quota | cand_q_quota[queue*RSY_QUOTA_W+:RSY_QUOTA_W];
        pick_beam = pick_beam | q_beam[queue*RSY_BEAM_W+:RSY_BEAM_W];
        pick_dm = pick_dm | q_dm[queue*RSY_DM_W+:RSY_DM_W];
        pick_tag = pick_tag | q_tag[queue*RSY_JTAG_W+:RSY_JTAG_W];
        pick_desc_addr = pick_desc_addr | q_desc_addr[queue*AW+:AW];
        pick_queue = pick_queue | queue[QW-1:0];
      end
    end
    pick_held = |(q_held & visit_select);
  end

  // job slots
  wire [JS-1:0] slot_cancel;
  wire [JS-1:0] slot_in_use;
  wire [JS*QN-1:0] slot_queue_select;

  genvar slot;
  generate
    for (slot = 0; slot < JS; slot = slot + 1) begin : g_slot
      reg [QW-1:0] queue_q;
      reg [NW-1:0] nbins_q;
      reg [AW-1:0] addr_q;
      reg [RSY_WIN_W-1:0] window_q;
      reg [TW-1:0] thresh_q;
      reg [RSY_QUOTA_W-1:0] quota_q;
      reg [RSY_BEAM_W-1:0] beam_q;
      reg [RSY_DM_W-1:0] dm_q;
      reg [RSY_JTAG_W-1:0] tag_q;
      reg [AW-1:0] desc_addr_q;
      reg invalid_q;
      reg valid_q;
      reg abort_q;
      reg fail_q;
      reg done_q;

      wire turn_here;
      wire load;
      wire release_slot;
      wire [QN-1:0] owner;

      assign turn_here = (turn_q == slot[0]);
      assign load = visit_valid && turn_here && pick_held;
      assign slot_cancel[slot] = disp_cancel && turn_here;
      assign slot_in_use[slot] = valid_q && !slot_cancel[slot];
      assign release_slot = valid_q && (done_q || cand_job_done[slot]) && pref_job_idle[slot];
      assign owner = {{(QN - 1) {1'b0}}, 1'b1} << queue_q;
      assign slot_queue_select[slot*QN+:QN] = slot_in_use[slot] ? owner : {QN{1'b0}};

      // descriptor copy, loaded ahead of the dispatch decision while the slot is free
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          queue_q <= {QW{1'b0}};
          nbins_q <= {NW{1'b0}};
          addr_q <= {AW{1'b0}};
          window_q <= {RSY_WIN_W{1'b0}};
          thresh_q <= {TW{1'b0}};
          quota_q <= {RSY_QUOTA_W{1'b0}};
          beam_q <= {RSY_BEAM_W{1'b0}};
          dm_q <= {RSY_DM_W{1'b0}};
          tag_q <= {RSY_JTAG_W{1'b0}};
          desc_addr_q <= {AW{1'b0}};
          invalid_q <= 1'b0;
        end else if (load) begin
          queue_q <= pick_queue;
          nbins_q <= visit_invalid ? {NW{1'b0}} : pick_nbins;
          addr_q <= pick_addr;
          window_q <= pick_window;
          thresh_q <= pick_thresh;
          quota_q <= visit_invalid ? {RSY_QUOTA_W{1'b0}} : pick_quota;
          beam_q <= pick_beam;
          dm_q <= pick_dm;
          tag_q <= pick_tag;
          desc_addr_q <= pick_desc_addr;
          invalid_q <= visit_invalid;
        end
      end

      // occupancy and kill state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          abort_q <= 1'b0;
          fail_q  <= 1'b0;
          done_q  <= 1'b0;
        end else begin
          if (visit_take && turn_here) begin
            valid_q <= 1'b1;
          end else if (slot_cancel[slot] || release_slot) begin
            valid_q <= 1'b0;
          end

          if (release_slot) begin
            abort_q <= 1'b0;
            fail_q  <= 1'b0;
            done_q  <= 1'b0;
          end else begin
            if (slot_in_use[slot] && |(owner & cand_q_abort)) begin
              abort_q <= 1'b1;
            end
            if (slot_in_use[slot] && rtn_fail_set[slot]) begin
              fail_q <= 1'b1;
            end
            if (slot_in_use[slot] && cand_job_done[slot]) begin
              done_q <= 1'b1;
            end
          end
        end
      end

      assign slot_valid[slot] = valid_q;
      assign sched_slot_valid[slot] = slot_in_use[slot];
      assign sched_slot_queue[slot*QW+:QW] = queue_q;
      assign sched_slot_nbins[slot*NW+:NW] = nbins_q;
      assign sched_slot_addr[slot*AW+:AW] = addr_q;
      assign sched_slot_window[slot*RSY_WIN_W+:RSY_WIN_W] = window_q;
      assign sched_slot_thresh[slot*TW+:TW] = thresh_q;
      assign sched_slot_quota[slot*RSY_QUOTA_W+:RSY_QUOTA_W] = quota_q;
      assign sched_slot_beam[slot*RSY_BEAM_W+:RSY_BEAM_W] = beam_q;
      assign sched_slot_dm[slot*RSY_DM_W+:RSY_DM_W] = dm_q;
      assign sched_slot_tag[slot*RSY_JTAG_W+:RSY_JTAG_W] = tag_q;
      assign sched_slot_desc_addr[slot*AW+:AW] = desc_addr_q;
      assign sched_slot_invalid[slot] = invalid_q;
      assign sched_slot_abort[slot] = abort_q;
      assign sched_slot_fail[slot] = fail_q;
      assign sched_slot_kill[slot] = abort_q || fail_q;
    end
  endgenerate

  // slot turn and dispatch
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= 1'b0;
    end else if (disp_commit) begin
      turn_q <= !turn_q;
    end
  end

  assign sched_disp_valid = disp_commit;
  assign sched_disp_slot  = turn_q;
  assign sched_disp_queue = disp_queue;
  assign sched_disp_quota = sched_slot_quota[turn_q*RSY_QUOTA_W+:RSY_QUOTA_W];

  // queue status and abort completion
  reg [QN-1:0] in_slot;
  integer job;

  always @(*) begin
    in_slot = {QN{1'b0}};
    for (job = 0; job < JS; job = job + 1) begin
      in_slot = in_slot | slot_queue_select[job*QN+:QN];
    end
  end

  assign sched_q_idle = ~in_slot & ~q_outstanding;
  assign sched_q_busy = in_slot | q_outstanding;
  assign sched_q_drained = cand_q_drain & ~in_slot;
  assign sched_q_abort_done = abort_pending_q & ~cand_q_abort & ~in_slot & ~q_outstanding;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pending_q <= {QN{1'b0}};
    end else begin
      abort_pending_q <= (abort_pending_q & ~sched_q_abort_done) | cand_q_abort;
    end
  end

endmodule

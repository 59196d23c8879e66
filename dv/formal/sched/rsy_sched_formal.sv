module rsy_sched_formal (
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
  pref_sched_ar_ready,
  rtn_desc_valid,
  rtn_desc_queue,
  rtn_desc_data,
  rtn_desc_last,
  rtn_desc_error,
  rtn_fail_set,
  pref_job_idle,
  cand_job_done,
  lkp_charge_valid,
  lkp_charge_slot,
  lkp_charge_cycles,
  charge_watch,
  lemma_deficit,
  lemma_first,
  lemma_second
);
  `include "rsy_params.vh"

  localparam QN = RSY_QUEUES;
  localparam QW = RSY_QW;
  localparam JS = RSY_JOB_SLOTS;
  localparam LV = RSY_LEVELS;
  localparam AW = RSY_AXI_AW;
  localparam NW = RSY_NBINS_W;
  localparam UW = RSY_QUANTUM_W;
  localparam DW = RSY_DEFICIT_W;
  localparam PROGRESS_CYCLES = 4 * QN + 4;

  input wire clk;
  input wire rst_n;
  input wire [QN-1:0] cand_q_enable;
  input wire [QN-1:0] cand_q_drain;
  input wire [QN-1:0] cand_q_abort;
  input wire [QN-1:0] cand_q_ring_reset;
  input wire [QN*AW-1:0] cand_q_desc_base;
  input wire [QN*RSY_DSIZE_W-1:0] cand_q_desc_size;
  input wire [QN*RSY_DPTR_W-1:0] cand_q_desc_tail;
  input wire [QN*UW-1:0] cand_q_quantum;
  input wire [QN*RSY_QUOTA_W-1:0] cand_q_quota;
  input wire [QN-1:0] cand_q_quota_fits;
  input wire [QN-1:0] cand_q_reserve_ok;
  input wire [QN-1:0] cand_q_halt;
  input wire pref_sched_ar_ready;
  input wire rtn_desc_valid;
  input wire [QW-1:0] rtn_desc_queue;
  input wire [RSY_AXI_DW-1:0] rtn_desc_data;
  input wire rtn_desc_last;
  input wire rtn_desc_error;
  input wire [JS-1:0] rtn_fail_set;
  input wire [JS-1:0] pref_job_idle;
  input wire [JS-1:0] cand_job_done;
  input wire lkp_charge_valid;
  input wire lkp_charge_slot;
  input wire [RSY_CHARGE_W-1:0] lkp_charge_cycles;
  input wire charge_watch;
  input wire [DW-1:0] lemma_deficit;
  input wire [DW-1:0] lemma_first;
  input wire [DW-1:0] lemma_second;

  wire [QN-1:0] sched_q_idle;
  wire [QN-1:0] sched_q_busy;
  wire [QN-1:0] sched_q_drained;
  wire [QN-1:0] sched_q_abort_done;
  wire [QN-1:0] sched_q_desc_error;
  wire sched_ar_valid;
  wire [RSY_AXI_IDW-1:0] sched_ar_id;
  wire [AW-1:0] sched_ar_addr;
  wire [7:0] sched_ar_len;
  wire sched_disp_valid;
  wire sched_disp_slot;
  wire [QW-1:0] sched_disp_queue;
  wire [RSY_QUOTA_W-1:0] sched_disp_quota;
  wire [JS-1:0] sched_slot_valid;
  wire [JS*QW-1:0] sched_slot_queue;
  wire [JS*NW-1:0] sched_slot_nbins;
  wire [JS*AW-1:0] sched_slot_addr;
  wire [JS*RSY_WIN_W-1:0] sched_slot_window;
  wire [JS*LV*RSY_THR_W-1:0] sched_slot_thresh;
  wire [JS*RSY_QUOTA_W-1:0] sched_slot_quota;
  wire [JS*RSY_BEAM_W-1:0] sched_slot_beam;
  wire [JS*RSY_DM_W-1:0] sched_slot_dm;
  wire [JS*RSY_JTAG_W-1:0] sched_slot_tag;
  wire [JS*AW-1:0] sched_slot_desc_addr;
  wire [JS-1:0] sched_slot_invalid;
  wire [JS-1:0] sched_slot_abort;
  wire [JS-1:0] sched_slot_fail;
  wire [JS-1:0] sched_slot_kill;

  rsy_sched dut (
    .clk                 (clk),
    .rst_n               (rst_n),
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

  // reset in the first cycle only
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started_q);
  end

  // environment state
  reg [QN-1:0] read_open_q;
  reg [QN-1:0] read_beat_q;
  reg [JS-1:0] done_seen_q;
  reg turn_q;
  reg [JS-1:0] slot_valid_prev_q;
  reg ar_stall_q;
  reg [RSY_AXI_IDW-1:0] ar_id_prev_q;
  reg [AW-1:0] ar_addr_prev_q;

  wire ar_fire;
  wire [QW-1:0] ar_queue;
  integer q;
  integer p;

  assign ar_fire = sched_ar_valid && pref_sched_ar_ready;
  assign ar_queue = sched_ar_id[QW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q <= {QN{1'b0}};
      read_beat_q <= {QN{1'b0}};
      done_seen_q <= {JS{1'b0}};
      turn_q <= 1'b0;
      slot_valid_prev_q <= {JS{1'b0}};
      ar_stall_q <= 1'b0;
      ar_id_prev_q <= {RSY_AXI_IDW{1'b0}};
      ar_addr_prev_q <= {AW{1'b0}};
    end else begin
      for (q = 0; q < QN; q = q + 1) begin
        if (ar_fire && ar_queue == q) begin
          read_open_q[q] <= 1'b1;
        end else if (rtn_desc_valid && rtn_desc_queue == q && rtn_desc_last) begin
          read_open_q[q] <= 1'b0;
        end
        if (rtn_desc_valid && rtn_desc_queue == q) begin
          read_beat_q[q] <= !rtn_desc_last;
        end
      end

      for (p = 0; p < JS; p = p + 1) begin
        if (sched_disp_valid && sched_disp_slot == p) begin
          done_seen_q[p] <= 1'b0;
        end else if (cand_job_done[p]) begin
          done_seen_q[p] <= 1'b1;
        end
      end

      if (sched_disp_valid) begin
        turn_q <= !turn_q;
      end
      slot_valid_prev_q <= sched_slot_valid;
      ar_stall_q <= sched_ar_valid && !pref_sched_ar_ready;
      ar_id_prev_q <= sched_ar_id;
      ar_addr_prev_q <= sched_ar_addr;
    end
  end

  // environment: the router, register bank and job-slot users keep their protocols
  always @(*) begin
    if (started_q) begin
      assume (!rtn_desc_valid || (read_open_q[rtn_desc_queue] &&
                                  (rtn_desc_last == (read_beat_q[rtn_desc_queue] == RSY_DESC_BEATS - 1))));
      assume ((cand_q_ring_reset & ~(~cand_q_enable & sched_q_idle)) == {QN{1'b0}});
      assume ((cand_job_done & ~(sched_slot_valid & ~done_seen_q)) == {JS{1'b0}});
    end
  end

`ifdef RSY_FORMAL_DRR
  localparam PHI_MAX = 4 * QN - 1;

  // queue q is eligible while every visit of q would take it
  reg [QN*UW-1:0] quantum_prev_q;
  reg [QN-1:0] eligible;
  reg [QN-1:0] disp_onehot;

  always @(posedge clk) begin
    quantum_prev_q <= cand_q_quantum;
  end

  always @(*) begin
    for (q = 0; q < QN; q = q + 1) begin
      eligible[q] = cand_q_enable[q] && !cand_q_drain[q] && !cand_q_halt[q] &&
                    !dut.q_desc_halt[q] && dut.q_held[q] && !dut.abort_pending_q[q] &&
                    !cand_q_abort[q] && !dut.q_deficit[q*DW+DW-1] &&
                    (cand_q_quantum[q*UW+:UW] == quantum_prev_q[q*UW+:UW]) &&
                    ((!dut.q_struct_ok[q] || !cand_q_quota_fits[q]) ||
                     (cand_q_reserve_ok[q] &&
                      ({1'b0, dut.q_nbins[q*NW+:NW]} <= {1'b0, cand_q_quantum[q*UW+:UW]})));
      disp_onehot[q] = sched_disp_valid && (sched_disp_queue == q);
    end
  end

  // dispatches of p since q became eligible, and free-slot cycles q waited
  reg [1:0] since_q[0:QN*QN-1];
  reg [7:0] wait_q[0:QN-1];
  reg bound_hit;
  reg wait_over;

  always @(*) begin
    bound_hit = 1'b0;
    wait_over = 1'b0;
    for (q = 0; q < QN; q = q + 1) begin
      for (p = 0; p < QN; p = p + 1) begin
        if (p != q && disp_onehot[p] && eligible[q] && since_q[q*QN+p] != 2'd0) begin
          bound_hit = 1'b1;
        end
      end
      if (wait_q[q] > PROGRESS_CYCLES) begin
        wait_over = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (q = 0; q < QN; q = q + 1) begin
        wait_q[q] <= 8'd0;
        for (p = 0; p < QN; p = p + 1) begin
          since_q[q*QN+p] <= 2'd0;
        end
      end
    end else begin
      for (q = 0; q < QN; q = q + 1) begin
        for (p = 0; p < QN; p = p + 1) begin
          if (!eligible[q] || disp_onehot[q]) begin
            since_q[q*QN+p] <= 2'd0;
          end else if (disp_onehot[p] && since_q[q*QN+p] != 2'd3) begin
            since_q[q*QN+p] <= since_q[q*QN+p] + 2'd1;
          end
        end

        if (!eligible[q] || disp_onehot[q]) begin
          wait_q[q] <= 8'd0;
        end else if (!sched_slot_valid[turn_q] && wait_q[q] != 8'hff) begin
          wait_q[q] <= wait_q[q] + 8'd1;
        end
      end
    end
  end

  // visit pipeline taps
  wire v1_valid;
  wire v2_valid;
  wire d_valid;
  wire [QW-1:0] visit_ptr;
  wire [QW-1:0] v1_queue;
  wire [QW-1:0] v2_queue;
  wire [QW-1:0] d_queue;
  wire [QN-1:0] v2_select;
  wire [QN-1:0] d_select;
  wire visit_open;
  wire v2_take;
  wire [QW-1:0] head;

  assign v1_valid = dut.u_drr.v1_valid_q;
  assign v2_valid = dut.u_drr.v2_valid_q;
  assign d_valid = dut.u_drr.d_valid_q;
  assign visit_ptr = dut.u_drr.visit_ptr_q;
  assign v1_queue = dut.u_drr.v1_queue_q;
  assign v2_queue = dut.u_drr.v2_queue_q;
  assign d_queue = dut.u_drr.d_queue_q;
  assign v2_select = dut.u_drr.v2_select_q;
  assign d_select = dut.u_drr.d_select_q;
  assign visit_open = dut.u_drr.visit_open;
  assign v2_take = dut.u_drr.v2_take;

  // oldest queue not yet passed by the visit order
  assign head = d_valid ? d_queue : v2_valid ? v2_queue : v1_valid ? v1_queue : visit_ptr;

  // a visit is fresh when its queue was eligible at every stage so far
  reg fresh1_q;
  reg fresh2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh1_q <= 1'b0;
      fresh2_q <= 1'b0;
    end else begin
      if (visit_open) begin
        fresh1_q <= eligible[visit_ptr];
      end
      if (v1_valid) begin
        fresh2_q <= fresh1_q && eligible[v1_queue];
      end
    end
  end

  // free-slot cycles that queue q can still wait, from the pipeline state
  reg [7:0] phi[0:QN-1];
  reg [QW-1:0] ahead;
  reg region_ok;
  reg [QW-1:0] rel_head;
  reg [QW-1:0] rel_q;

  always @(*) begin
    for (q = 0; q < QN; q = q + 1) begin
      if (d_valid) begin
        ahead = q[QW-1:0] - d_queue;
        phi[q] = (d_queue == q) ? 8'd0 : 8'd4 * ahead;
      end else if (v2_valid) begin
        ahead = q[QW-1:0] - v2_queue;
        if (v2_queue == q) begin
          phi[q] = fresh2_q ? 8'd1 : PHI_MAX - 1;
        end else if (v1_queue == q && !fresh1_q) begin
          phi[q] = PHI_MAX;
        end else begin
          phi[q] = 8'd4 * ahead + 8'd1;
        end
      end else if (v1_valid) begin
        ahead = q[QW-1:0] - v1_queue;
        if (v1_queue == q) begin
          phi[q] = fresh1_q ? 8'd2 : PHI_MAX;
        end else begin
          phi[q] = 8'd4 * ahead + 8'd2;
        end
      end else begin
        ahead = q[QW-1:0] - visit_ptr;
        phi[q] = 8'd4 * ahead + 8'd3;
      end
    end

    region_ok = 1'b1;
    for (q = 0; q < QN; q = q + 1) begin
      for (p = 0; p < QN; p = p + 1) begin
        rel_head = head - p[QW-1:0] - 1'b1;
        rel_q = q[QW-1:0] - p[QW-1:0] - 1'b1;
        if (p != q && eligible[q] && since_q[q*QN+p] != 2'd0) begin
          if (rel_head > rel_q) begin
            region_ok = 1'b0;
          end
          if (v2_valid && v2_queue == q && !fresh2_q) begin
            region_ok = 1'b0;
          end
          if (v1_valid && v1_queue == q && !fresh1_q) begin
            region_ok = 1'b0;
          end
        end
      end
    end
  end

  // fetch taps
  reg fetch_ok;
  reg [2:0] inflight;

  always @(*) begin
    fetch_ok = 1'b1;
    for (q = 0; q < QN; q = q + 1) begin
      inflight = {2'd0, dut.u_fetch.select_valid_q && dut.u_fetch.select_queue_q == q} +
                 {2'd0, dut.u_fetch.issue_valid_q && dut.u_fetch.issue_queue_q == q} +
                 {2'd0, dut.u_fetch.ar_valid_q && dut.u_fetch.ar_queue_q == q} +
                 {2'd0, read_open_q[q]};
      if (inflight > 3'd1 || (inflight == 3'd1) != dut.q_outstanding[q]) begin
        fetch_ok = 1'b0;
      end
      if (dut.q_held[q] && dut.q_outstanding[q]) begin
        fetch_ok = 1'b0;
      end
      if (read_beat_q[q] && !read_open_q[q]) begin
        fetch_ok = 1'b0;
      end
    end
  end

  // helper invariants, each proved with the properties
  always @(*) begin
    if (rst_n) begin
      assert (fetch_ok);
      assert (turn_q == dut.turn_q);
      assert (!d_valid || (!v1_valid && !v2_valid && visit_ptr == d_queue + 1'b1 &&
                           d_select == ({{(QN - 1) {1'b0}}, 1'b1} << d_queue) &&
                           dut.slot_valid[dut.turn_q]));
      assert (!v2_valid || (v1_valid && v1_queue == v2_queue + 1'b1 &&
                            v2_select == ({{(QN - 1) {1'b0}}, 1'b1} << v2_queue)));
      assert (!v1_valid || (visit_ptr == v1_queue + 1'b1 && !dut.slot_valid[dut.turn_q]));
      assert (!(v2_valid && fresh2_q && eligible[v2_queue]) || v2_take);
      assert (region_ok);
      for (q = 0; q < QN; q = q + 1) begin
        assert (!eligible[q] || ({1'b0, wait_q[q]} + {1'b0, phi[q]} <= PHI_MAX));
      end
    end
  end

  // wait bound and progress
  always @(*) begin
    if (rst_n) begin
      assert (!bound_hit);
      assert (!wait_over);
    end
  end

  // reached by sched_drr_cover.sby
  always @(*) begin
    if (rst_n) begin
      cover (eligible[1] && wait_q[1] == PHI_MAX);
      cover (eligible[1] && since_q[1*QN+3] != 2'd0 && since_q[1*QN+2] != 2'd0);
      cover (eligible[1] && wait_q[1] != 8'd0 && dut.u_drr.disp_cancel);
      cover (eligible[1] && wait_q[1] != 8'd0 && dut.q_desc_halt[2]);
      cover (eligible[1] && wait_q[1] != 8'd0 && dut.q_deficit[DW-1]);
    end
  end
`elsif RSY_FORMAL_CHARGE
  localparam CW = RSY_CHARGE_W;
  localparam LW = DW / 2;
  localparam ENTRY_WAIT = 6 * QN - 1;
  localparam APPLY_WAIT = 4;
  localparam [DW-1:0] DEFICIT_MIN = {1'b1, {(DW - 1) {1'b0}}};
  localparam WATCH_IDLE = 3'd0;
  localparam WATCH_ENTRY = 3'd1;
  localparam WATCH_APPLY = 3'd2;
  localparam WATCH_WRITE = 3'd3;
  localparam WATCH_STORED = 3'd4;

  // saturated sum of waiting charges
  function automatic [DW-1:0] sum_of;
    input [DW-1:0] waiting;
    input [DW-1:0] amount;
    reg [DW:0] total;
    begin
      total = {1'b0, waiting} + {1'b0, amount};
      sum_of = total[DW] ? {DW{1'b1}} : total[DW-1:0];
    end
  endfunction

  // deficit less a charge, with the floor at -2^25
  function automatic [DW-1:0] less;
    input [DW-1:0] deficit;
    input [DW-1:0] amount;
    reg [DW+1:0] diff;
    begin
      diff = {{2{deficit[DW-1]}}, deficit} - {2'b00, amount};
      less = (diff[DW+1:DW-1] == 3'b000 || diff[DW+1:DW-1] == 3'b111) ? diff[DW-1:0] : DEFICIT_MIN;
    end
  endfunction

  // The charge issued in a cycle with charge_watch high, while no other is followed, is
  // followed through its queue's entry, the apply stage and the write stage into the
  // deficit, together with the charges that join it in the entry. charge_watch is free,
  // so the properties hold for every charge.
  reg [2:0] watch_state_q;
  reg [QW-1:0] watch_queue_q;
  reg [QN-1:0] watch_select_q;
  reg [DW-1:0] watch_sum_q;
  reg after_valid_q;
  reg [DW-1:0] after_sum_q;
  reg [DW-1:0] watch_before_q;
  reg [LW:0] watch_low_q;
  reg [DW-1:0] watch_result_q;
  reg [7:0] entry_wait_q[0:QN-1];
  reg [7:0] apply_wait_q;

  wire [QW-1:0] charge_owner;
  wire [DW-1:0] charge_amount;
  wire charge_here;
  wire take_here;
  wire owner_taken;
  wire [DW-1:0] watch_deficit;
  wire [DW-1:0] watch_pend;
  wire [DW-1:0] owner_pend;
  wire [QN-1:0] visit_write;
  reg waits_ok;
  reg empty_ok;

  assign charge_owner = sched_slot_queue[lkp_charge_slot*QW+:QW];
  assign charge_amount = {{(DW - CW) {1'b0}}, lkp_charge_cycles};
  assign charge_here = lkp_charge_valid && charge_owner == watch_queue_q;
  assign take_here = dut.u_drr.pick_load && dut.u_drr.pick_queue == watch_queue_q;
  assign owner_taken = dut.u_drr.pick_load && dut.u_drr.pick_queue == charge_owner;
  assign watch_deficit = dut.q_deficit[watch_queue_q*DW+:DW];
  assign watch_pend = dut.u_drr.pend_amount[watch_queue_q*DW+:DW];
  assign owner_pend = dut.u_drr.pend_amount[charge_owner*DW+:DW];
  assign visit_write = ((dut.u_drr.v2_valid_q && !dut.u_drr.v2_take) ? dut.u_drr.v2_select_q : {QN{1'b0}}) |
                       (dut.u_drr.disp_commit ? dut.u_drr.d_select_q : {QN{1'b0}});

  // An occupied entry is taken after the entries between the last one taken and
  // itself, each of which holds the apply stage at most APPLY_WAIT + 2 cycles.
  reg [QW-1:0] ahead;
  reg [9:0] wait_left;

  always @(*) begin
    waits_ok = apply_wait_q <= APPLY_WAIT;
    empty_ok = 1'b1;
    for (q = 0; q < QN; q = q + 1) begin
      ahead = q[QW-1:0] - dut.u_drr.pick_last_q - 1'b1;
      wait_left = {2'd0, entry_wait_q[q]} + (APPLY_WAIT + 2) * {7'd0, ahead} +
                  (dut.u_drr.apply_valid_q ? APPLY_WAIT + 1 - {2'd0, apply_wait_q} : 10'd0);
      if (dut.u_drr.pend_valid_q[q] && (entry_wait_q[q] > ENTRY_WAIT || wait_left > ENTRY_WAIT)) begin
        waits_ok = 1'b0;
      end
      if (!dut.u_drr.pend_valid_q[q] && dut.u_drr.pend_amount[q*DW+:DW] != {DW{1'b0}}) begin
        empty_ok = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_state_q <= WATCH_IDLE;
      watch_queue_q <= {QW{1'b0}};
      watch_select_q <= {QN{1'b0}};
      watch_sum_q <= {DW{1'b0}};
      after_valid_q <= 1'b0;
      after_sum_q <= {DW{1'b0}};
      watch_before_q <= {DW{1'b0}};
      watch_low_q <= {(LW + 1) {1'b0}};
      watch_result_q <= {DW{1'b0}};
      for (q = 0; q < QN; q = q + 1) begin
        entry_wait_q[q] <= 8'd0;
      end
      apply_wait_q <= 8'd0;
    end else begin
      // cycles a queue's charge has waited for the apply stage, and the apply stage for its queue
      for (q = 0; q < QN; q = q + 1) begin
        if (!dut.u_drr.pend_valid_q[q] || (dut.u_drr.pick_load && dut.u_drr.pick_queue == q)) begin
          entry_wait_q[q] <= 8'd0;
        end else if (entry_wait_q[q] != 8'hff) begin
          entry_wait_q[q] <= entry_wait_q[q] + 8'd1;
        end
      end
      if (!dut.u_drr.apply_valid_q || dut.u_drr.apply_valid) begin
        apply_wait_q <= 8'd0;
      end else if (apply_wait_q != 8'hff) begin
        apply_wait_q <= apply_wait_q + 8'd1;
      end

      // charges of the followed queue that arrive after its entry was taken
      if (watch_state_q == WATCH_ENTRY) begin
        after_valid_q <= charge_here && take_here;
        after_sum_q <= (charge_here && take_here) ? charge_amount : {DW{1'b0}};
      end else if (charge_here) begin
        after_valid_q <= 1'b1;
        after_sum_q <= after_valid_q ? sum_of(after_sum_q, charge_amount) : charge_amount;
      end

      case (watch_state_q)
        WATCH_IDLE: begin
          if (lkp_charge_valid && charge_watch) begin
            watch_state_q <= WATCH_ENTRY;
            watch_queue_q <= charge_owner;
            watch_select_q <= {{(QN - 1) {1'b0}}, 1'b1} << charge_owner;
            watch_sum_q <= (dut.u_drr.pend_valid_q[charge_owner] && !owner_taken)
                         ? sum_of(owner_pend, charge_amount) : charge_amount;
          end
        end
        WATCH_ENTRY: begin
          if (take_here) begin
            watch_state_q <= WATCH_APPLY;
          end else if (charge_here) begin
            watch_sum_q <= sum_of(watch_sum_q, charge_amount);
          end
        end
        WATCH_APPLY: begin
          if (dut.u_drr.apply_valid) begin
            watch_state_q <= WATCH_WRITE;
            watch_before_q <= watch_deficit;
            watch_low_q <= {1'b0, watch_deficit[LW-1:0]} - {1'b0, watch_sum_q[LW-1:0]};
            watch_result_q <= less(watch_deficit, watch_sum_q);
          end
        end
        WATCH_WRITE: begin
          watch_state_q <= WATCH_STORED;
        end
        default: begin
          watch_state_q <= WATCH_IDLE;
        end
      endcase
    end
  end

  // The path properties are proved by sched_charge*.sby and taken as given by
  // sched_charge_value*.sby, which proves the arithmetic by induction.
`ifdef RSY_FORMAL_CHARGE_VALUE
`define RSY_CHARGE_PATH assume
`else
`define RSY_CHARGE_PATH assert
`endif

  always @(*) begin
    if (rst_n) begin
      assert (watch_state_q == WATCH_IDLE ||
              watch_select_q == ({{(QN - 1) {1'b0}}, 1'b1} << watch_queue_q));

      // the apply stage takes a waiting entry and holds exactly one queue
      `RSY_CHARGE_PATH (!dut.u_drr.pick_load || dut.u_drr.pend_valid_q[dut.u_drr.pick_queue]);
      `RSY_CHARGE_PATH (!dut.u_drr.apply_valid_q ||
                        (dut.u_drr.apply_select_q != {QN{1'b0}} &&
                         (dut.u_drr.apply_select_q & (dut.u_drr.apply_select_q - 1'b1)) == {QN{1'b0}}));

      // the followed charge waits in its queue's entry, then in the apply stage, and is
      // written once, with no visit writing the deficit in the apply or the write cycle
      if (watch_state_q == WATCH_ENTRY) begin
        `RSY_CHARGE_PATH (dut.u_drr.pend_valid_q[watch_queue_q]);
      end
      if (watch_state_q == WATCH_APPLY) begin
        `RSY_CHARGE_PATH (dut.u_drr.apply_valid_q && dut.u_drr.apply_select_q == watch_select_q);
        `RSY_CHARGE_PATH (!dut.u_drr.apply_valid || (visit_write & watch_select_q) == {QN{1'b0}});
      end
      if (watch_state_q == WATCH_WRITE) begin
        `RSY_CHARGE_PATH (dut.u_drr.write_valid_q && dut.u_drr.write_select_q == watch_select_q &&
                          !dut.u_drr.apply_valid_q);
        `RSY_CHARGE_PATH ((visit_write & watch_select_q) == {QN{1'b0}});
      end

      // once the entry is taken it holds only charges that came later
      if (watch_state_q == WATCH_APPLY || watch_state_q == WATCH_WRITE) begin
        `RSY_CHARGE_PATH (dut.u_drr.pend_valid_q[watch_queue_q] == after_valid_q);
      end

      // bounded waits
      `RSY_CHARGE_PATH (waits_ok);

`ifdef RSY_FORMAL_CHARGE_VALUE
      // amounts: the entry and the apply stage hold the saturated sum of their charges
      assert (empty_ok);
      if (watch_state_q == WATCH_ENTRY) begin
        assert (watch_pend == watch_sum_q);
      end
      if (watch_state_q == WATCH_APPLY) begin
        assert (dut.u_drr.apply_amount_q == watch_sum_q);
      end
      if ((watch_state_q == WATCH_APPLY || watch_state_q == WATCH_WRITE) && after_valid_q) begin
        assert (watch_pend == after_sum_q);
      end

      // the write stage holds the deficit read at the apply and the sum, split after bit
      // LW, and the deficit then holds their difference with the floor
      if (watch_state_q == WATCH_WRITE) begin
        assert (dut.u_drr.write_high_q == watch_before_q[DW-1:LW] &&
                dut.u_drr.write_amount_q == watch_sum_q[DW-1:LW] &&
                {dut.u_drr.write_borrow_q, dut.u_drr.write_low_q} == watch_low_q);
        assert (dut.u_drr.write_value == watch_result_q);
      end
      if (watch_state_q == WATCH_STORED) begin
        assert (watch_deficit == watch_result_q);
      end

      // subtracting a saturated sum once equals subtracting its parts in turn
      assert (less(less(lemma_deficit, lemma_first), lemma_second) ==
              less(lemma_deficit, sum_of(lemma_first, lemma_second)));
`endif
    end
  end
`else
  // every other property, against a free environment
  always @(*) begin
    if (rst_n) begin
      assert (!(ar_fire && read_open_q[ar_queue]));
      assert (!ar_stall_q || (sched_ar_valid && sched_ar_id == ar_id_prev_q &&
                              sched_ar_addr == ar_addr_prev_q));
      assert (!sched_disp_valid || !slot_valid_prev_q[sched_disp_slot]);
      assert (!sched_disp_valid || sched_disp_slot == turn_q);
      assert (!sched_disp_valid || !cand_q_abort[sched_disp_queue]);
    end
  end
`endif

endmodule

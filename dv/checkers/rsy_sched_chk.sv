module rsy_sched_chk #(
  parameter int QN = 8,
  parameter int QW = 3,
  parameter int JS = 2,
  parameter int NW = 24,
  parameter int UW = 24,
  parameter int DW = 26,
  parameter int AW = 40,
  parameter int IDW = 7
) (
  input logic clk,
  input logic rst_n,
  input logic [QN-1:0] cand_q_enable,
  input logic [QN-1:0] cand_q_drain,
  input logic [QN-1:0] cand_q_abort,
  input logic [QN-1:0] cand_q_ring_reset,
  input logic [QN-1:0] cand_q_halt,
  input logic [QN-1:0] cand_q_quota_fits,
  input logic [QN-1:0] cand_q_reserve_ok,
  input logic [QN*UW-1:0] cand_q_quantum,
  input logic [QN-1:0] q_held,
  input logic [QN-1:0] q_desc_halt,
  input logic [QN-1:0] q_struct_ok,
  input logic [QN*NW-1:0] q_nbins,
  input logic [QN*DW-1:0] q_deficit,
  input logic [QN-1:0] abort_pending_q,
  input logic sched_ar_valid,
  input logic [IDW-1:0] sched_ar_id,
  input logic [AW-1:0] sched_ar_addr,
  input logic [7:0] sched_ar_len,
  input logic pref_sched_ar_ready,
  input logic rtn_desc_valid,
  input logic [QW-1:0] rtn_desc_queue,
  input logic rtn_desc_last,
  input logic sched_disp_valid,
  input logic sched_disp_slot,
  input logic [QW-1:0] sched_disp_queue,
  input logic [JS-1:0] sched_slot_valid,
  input logic [JS-1:0] sched_slot_abort,
  input logic [JS-1:0] sched_slot_fail,
  input logic [JS-1:0] sched_slot_kill,
  input logic [QN-1:0] q_outstanding,
  input logic turn,
  input logic [JS-1:0] slot_busy,
  input logic visit_open,
  input logic [QW-1:0] visit_ptr,
  input logic v1_valid,
  input logic [QW-1:0] v1_queue,
  input logic v2_valid,
  input logic [QW-1:0] v2_queue,
  input logic [QN-1:0] v2_select,
  input logic v2_take,
  input logic d_valid,
  input logic [QW-1:0] d_queue,
  input logic [QN-1:0] d_select,
  input logic fetch_select_valid,
  input logic [QW-1:0] fetch_select_queue,
  input logic fetch_issue_valid,
  input logic [QW-1:0] fetch_issue_queue,
  input logic fetch_ar_valid,
  input logic [QW-1:0] fetch_ar_queue
);

  localparam int PROGRESS_CYCLES = 4 * QN + 4;
  localparam int REMAIN_MAX = 4 * QN - 1;

  // eligible: ready at every visit and covered by one quantum. A quantum write
  // restarts the wait, because a visit in flight may carry the old quantum.
  logic [QN-1:0] eligible;
  logic [QN*UW-1:0] quantum_prev_q;
  logic [QN-1:0] disp_onehot;
  logic ar_fire;

  always_comb begin
    for (int q = 0; q < QN; q++) begin
      logic invalid;
      logic [NW-1:0] charge;
      invalid = !q_struct_ok[q] || !cand_q_quota_fits[q];
      charge = invalid ? '0 : q_nbins[q*NW+:NW];
      eligible[q] = cand_q_enable[q] && !cand_q_drain[q] && !cand_q_halt[q] && !q_desc_halt[q] &&
                    q_held[q] && !abort_pending_q[q] && !cand_q_abort[q] &&
                    (invalid || cand_q_reserve_ok[q]) && !q_deficit[q*DW+DW-1] &&
                    (cand_q_quantum[q*UW+:UW] == quantum_prev_q[q*UW+:UW]) &&
                    ({{(UW + 1 - NW) {1'b0}}, charge} <= {1'b0, cand_q_quantum[q*UW+:UW]});
      disp_onehot[q] = sched_disp_valid && (sched_disp_queue == q[QW-1:0]);
    end
  end

  assign ar_fire = sched_ar_valid && pref_sched_ar_ready;

  always_ff @(posedge clk) begin
    quantum_prev_q <= cand_q_quantum;
  end

  // dispatches of each queue p since queue q last dispatched or became eligible
  logic [1:0] since [QN][QN];
  logic [QN-1:0] bound_hit;
  logic [7:0] wait_cycles [QN];
  logic [QN-1:0] wait_over;
  logic turn_q;
  logic [JS-1:0] slot_valid_prev_q;
  logic [QN-1:0] read_open_q;
  logic [QN-1:0] read_beat_q;
  logic [QN-1:0] read_error;

  always_comb begin
    for (int q = 0; q < QN; q++) begin
      bound_hit[q] = 1'b0;
      for (int p = 0; p < QN; p++) begin
        if (p != q && disp_onehot[p] && eligible[q] && since[q][p] != 2'd0) begin
          bound_hit[q] = 1'b1;
        end
      end
      wait_over[q] = wait_cycles[q] > PROGRESS_CYCLES[7:0];
    end
  end

  always_comb begin
    for (int q = 0; q < QN; q++) begin
      read_error[q] = (ar_fire && (sched_ar_id == (IDW'(64) | IDW'(q))) && read_open_q[q]) ||
                      (rtn_desc_valid && (rtn_desc_queue == q[QW-1:0]) && !read_open_q[q]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < QN; q++) begin
        wait_cycles[q] <= '0;
        for (int p = 0; p < QN; p++) begin
          since[q][p] <= '0;
        end
      end
      turn_q <= 1'b0;
      slot_valid_prev_q <= '0;
      read_open_q <= '0;
      read_beat_q <= '0;
    end else begin
      for (int q = 0; q < QN; q++) begin
        for (int p = 0; p < QN; p++) begin
          if (!eligible[q] || disp_onehot[q]) begin
            since[q][p] <= '0;
          end else if (disp_onehot[p] && since[q][p] != 2'd3) begin
            since[q][p] <= since[q][p] + 2'd1;
          end
        end

        if (!eligible[q] || disp_onehot[q]) begin
          wait_cycles[q] <= '0;
        end else if (!sched_slot_valid[turn_q] && wait_cycles[q] != 8'hff) begin
          wait_cycles[q] <= wait_cycles[q] + 8'd1;
        end

        if (ar_fire && sched_ar_id == (IDW'(64) | IDW'(q))) begin
          read_open_q[q] <= 1'b1;
        end else if (rtn_desc_valid && rtn_desc_last && rtn_desc_queue == q[QW-1:0]) begin
          read_open_q[q] <= 1'b0;
        end
        if (rtn_desc_valid && rtn_desc_queue == q[QW-1:0]) begin
          read_beat_q[q] <= !rtn_desc_last;
        end
      end

      if (sched_disp_valid) begin
        turn_q <= !turn_q;
      end
      slot_valid_prev_q <= sched_slot_valid;
    end
  end

  // invariants that carry the bound and progress proofs
  logic [QW-1:0] head;
  logic fresh1_q;
  logic fresh2_q;
  logic [7:0] remain [QN];
  logic [QN-1:0] remain_over;
  logic [QN-1:0] region_error;
  logic [QN-1:0] fetch_error;

  // oldest queue not yet passed by the visit order
  assign head = d_valid ? d_queue : v2_valid ? v2_queue : v1_valid ? v1_queue : visit_ptr;

  // a visit is fresh when its queue was eligible at every stage so far
  always_ff @(posedge clk or negedge rst_n) begin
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

  // free-slot cycles that queue q can still wait, from the visit pipeline
  always_comb begin
    for (int q = 0; q < QN; q++) begin
      logic [QW-1:0] ahead;
      if (d_valid) begin
        ahead = q[QW-1:0] - d_queue;
        remain[q] = (d_queue == q[QW-1:0]) ? 8'd0 : 8'd4 * ahead;
      end else if (v2_valid) begin
        ahead = q[QW-1:0] - v2_queue;
        if (v2_queue == q[QW-1:0]) begin
          remain[q] = fresh2_q ? 8'd1 : 8'(REMAIN_MAX - 1);
        end else if (v1_queue == q[QW-1:0] && !fresh1_q) begin
          remain[q] = 8'(REMAIN_MAX);
        end else begin
          remain[q] = 8'd4 * ahead + 8'd1;
        end
      end else if (v1_valid) begin
        ahead = q[QW-1:0] - v1_queue;
        if (v1_queue == q[QW-1:0]) begin
          remain[q] = fresh1_q ? 8'd2 : 8'(REMAIN_MAX);
        end else begin
          remain[q] = 8'd4 * ahead + 8'd2;
        end
      end else begin
        ahead = q[QW-1:0] - visit_ptr;
        remain[q] = 8'd4 * ahead + 8'd3;
      end
      remain_over[q] = eligible[q] && ({1'b0, wait_cycles[q]} + {1'b0, remain[q]} > 9'(REMAIN_MAX));
    end
  end

  // after p was dispatched while q waited, q lies between p and the visit order's head
  always_comb begin
    for (int q = 0; q < QN; q++) begin
      region_error[q] = 1'b0;
      for (int p = 0; p < QN; p++) begin
        logic [QW-1:0] rel_head;
        logic [QW-1:0] rel_q;
        rel_head = head - p[QW-1:0] - 1'b1;
        rel_q = q[QW-1:0] - p[QW-1:0] - 1'b1;
        if (p != q && eligible[q] && since[q][p] != 2'd0 &&
            (rel_head > rel_q || (v2_valid && v2_queue == q[QW-1:0] && !fresh2_q) ||
             (v1_valid && v1_queue == q[QW-1:0] && !fresh1_q))) begin
          region_error[q] = 1'b1;
        end
      end
    end
  end

  // a descriptor read is in exactly one place while the queue has one outstanding
  always_comb begin
    for (int q = 0; q < QN; q++) begin
      int places;
      places = int'(fetch_select_valid && fetch_select_queue == q[QW-1:0]) +
               int'(fetch_issue_valid && fetch_issue_queue == q[QW-1:0]) +
               int'(fetch_ar_valid && fetch_ar_queue == q[QW-1:0]) + int'(read_open_q[q]);
      fetch_error[q] = places > 1 || (places == 1) != q_outstanding[q] ||
                       (q_held[q] && q_outstanding[q]) || (read_beat_q[q] && !read_open_q[q]);
    end
  end

  a_fetch_place :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_error == '0)
  else $error("sched: descriptor read state disagrees with the fetch pipeline");

  a_turn_model :
  assert property (@(posedge clk) disable iff (!rst_n) turn == turn_q)
  else $error("sched: slot turn differs from the dispatch count");

  a_visit_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n)
    !d_valid || (!v1_valid && !v2_valid && visit_ptr == d_queue + 1'b1 &&
                 d_select == QN'(1) << d_queue && slot_busy[turn]))
  else $error("sched: dispatch stage out of step with the visit pipeline");

  a_visit_stage2 :
  assert property (@(posedge clk) disable iff (!rst_n)
    !v2_valid || (v1_valid && v1_queue == v2_queue + 1'b1 && v2_select == QN'(1) << v2_queue))
  else $error("sched: visit stage 2 out of step with stage 1");

  a_visit_stage1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    !v1_valid || (visit_ptr == v1_queue + 1'b1 && !slot_busy[turn]))
  else $error("sched: visit stage 1 out of step with the visit pointer");

  a_visit_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(v2_valid && fresh2_q && eligible[v2_queue]) || v2_take)
  else $error("sched: an eligible queue was passed at a fresh visit");

  a_drr_region :
  assert property (@(posedge clk) disable iff (!rst_n) region_error == '0)
  else $error("sched: the visit order passed a waiting queue");

  a_drr_remain :
  assert property (@(posedge clk) disable iff (!rst_n) remain_over == '0)
  else $error("sched: a queue's wait and remaining visits exceed %0d free-slot cycles", REMAIN_MAX);

  // scheduler bound and progress
  a_drr_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bound_hit == '0)
  else $error("sched: a queue was dispatched twice while an eligible queue waited");

  a_drr_progress :
  assert property (@(posedge clk) disable iff (!rst_n) wait_over == '0)
  else $error("sched: an eligible queue waited more than %0d free-slot cycles", PROGRESS_CYCLES);

  // slots
  a_disp_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_disp_valid |-> !slot_valid_prev_q[sched_disp_slot])
  else $error("sched: dispatch into an occupied slot");

  a_disp_alternate :
  assert property (@(posedge clk) disable iff (!rst_n) sched_disp_valid |-> sched_disp_slot == turn_q)
  else $error("sched: job slots not used alternately");

  a_disp_slot_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_disp_valid |-> sched_slot_valid[sched_disp_slot])
  else $error("sched: dispatched slot not valid in the dispatch cycle");

  a_kill_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_slot_kill == (sched_slot_abort | sched_slot_fail))
  else $error("sched: kill differs from abort or fail");

  a_abort_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sched_slot_abort[0] && sched_slot_valid[0]) |=> sched_slot_abort[0] || !sched_slot_valid[0])
  else $error("sched: slot 0 abort cleared while the job was in the slot");

  // descriptor reads
  a_desc_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_error == '0)
  else $error("sched: second descriptor read of a queue, or a return without a read");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sched_ar_valid && !pref_sched_ar_ready) |=>
      (sched_ar_valid && $stable(sched_ar_id) && $stable(sched_ar_addr) && $stable(sched_ar_len)))
  else $error("sched: AR request changed while stalled");

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_ar_valid |-> (sched_ar_addr[5:0] == 6'd0) && sched_ar_id[IDW-1])
  else $error("sched: descriptor read misaligned or with a spectrum ID");

  // abort and ring reset win over a dispatch of the queue
  a_no_disp_on_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_disp_valid |-> !cand_q_abort[sched_disp_queue] && !cand_q_ring_reset[sched_disp_queue])
  else $error("sched: dispatch in the cycle its queue was aborted");

endmodule

bind rsy_sched rsy_sched_chk #(
  .QN (RSY_QUEUES),
  .QW (RSY_QW),
  .JS (RSY_JOB_SLOTS),
  .NW (RSY_NBINS_W),
  .UW (RSY_QUANTUM_W),
  .DW (RSY_DEFICIT_W),
  .AW (RSY_AXI_AW),
  .IDW(RSY_AXI_IDW)
) u_sched_chk (
  .clk                (clk),
  .rst_n              (rst_n),
  .cand_q_enable      (cand_q_enable),
  .cand_q_drain       (cand_q_drain),
  .cand_q_abort       (cand_q_abort),
  .cand_q_ring_reset  (cand_q_ring_reset),
  .cand_q_halt        (cand_q_halt),
  .cand_q_quota_fits  (cand_q_quota_fits),
  .cand_q_reserve_ok  (cand_q_reserve_ok),
  .cand_q_quantum     (cand_q_quantum),
  .q_held             (q_held),
  .q_desc_halt        (q_desc_halt),
  .q_struct_ok        (q_struct_ok),
  .q_nbins            (q_nbins),
  .q_deficit          (q_deficit),
  .abort_pending_q    (abort_pending_q),
  .sched_ar_valid     (sched_ar_valid),
  .sched_ar_id        (sched_ar_id),
  .sched_ar_addr      (sched_ar_addr),
  .sched_ar_len       (sched_ar_len),
  .pref_sched_ar_ready(pref_sched_ar_ready),
  .rtn_desc_valid     (rtn_desc_valid),
  .rtn_desc_queue     (rtn_desc_queue),
  .rtn_desc_last      (rtn_desc_last),
  .sched_disp_valid   (sched_disp_valid),
  .sched_disp_slot    (sched_disp_slot),
  .sched_disp_queue   (sched_disp_queue),
  .sched_slot_valid   (sched_slot_valid),
  .sched_slot_abort   (sched_slot_abort),
  .sched_slot_fail    (sched_slot_fail),
  .sched_slot_kill    (sched_slot_kill),
  .q_outstanding      (q_outstanding),
  .turn               (turn_q),
  .slot_busy          (slot_valid),
  .visit_open         (u_drr.visit_open),
  .visit_ptr          (u_drr.visit_ptr_q),
  .v1_valid           (u_drr.v1_valid_q),
  .v1_queue           (u_drr.v1_queue_q),
  .v2_valid           (u_drr.v2_valid_q),
  .v2_queue           (u_drr.v2_queue_q),
  .v2_select          (u_drr.v2_select_q),
  .v2_take            (u_drr.v2_take),
  .d_valid            (u_drr.d_valid_q),
  .d_queue            (u_drr.d_queue_q),
  .d_select           (u_drr.d_select_q),
  .fetch_select_valid (u_fetch.select_valid_q),
  .fetch_select_queue (u_fetch.select_queue_q),
  .fetch_issue_valid  (u_fetch.issue_valid_q),
  .fetch_issue_queue  (u_fetch.issue_queue_q),
  .fetch_ar_valid     (u_fetch.ar_valid_q),
  .fetch_ar_queue     (u_fetch.ar_queue_q)
);

// deficit charges inside the scheduling unit
module rsy_sched_drr_chk #(
  parameter int QN = 8,
  parameter int QW = 3,
  parameter int CW = 24,
  parameter int DW = 26,
  parameter int ENTRY_WAIT = 6 * QN - 1,
  parameter int APPLY_WAIT = 4
) (
  input logic clk,
  input logic rst_n,
  input logic charge_valid,
  input logic [QW-1:0] charge_queue,
  input logic [CW-1:0] charge_cycles,
  input logic [QN-1:0] pend_valid_q,
  input logic [QN*DW-1:0] pend_amount,
  input logic pick_load,
  input logic [QW-1:0] pick_queue,
  input logic [QW-1:0] pick_last_q,
  input logic apply_valid_q,
  input logic apply_valid,
  input logic [QN-1:0] apply_select_q,
  input logic [DW-1:0] apply_amount_q,
  input logic write_valid_q,
  input logic [QN-1:0] write_select_q,
  input logic [DW-DW/2-1:0] write_high_q,
  input logic [DW-DW/2-1:0] write_amount_q,
  input logic [DW/2-1:0] write_low_q,
  input logic write_borrow_q,
  input logic v2_valid_q,
  input logic v2_take,
  input logic [QN-1:0] v2_select_q,
  input logic disp_commit,
  input logic [QN-1:0] d_select_q,
  input logic [QN*DW-1:0] q_deficit
);

  localparam int LW = DW / 2;
  localparam longint SUM_MAX = (longint'(1) << DW) - 1;
  localparam longint DEFICIT_FLOOR = -(longint'(1) << (DW - 1));

  logic [QN-1:0] visit_write;

  assign visit_write = ((v2_valid_q && !v2_take) ? v2_select_q : '0) | (disp_commit ? d_select_q : '0);

  // Every charge is followed from its queue's entry to the deficit. The model
  // keeps the exact sum of the charges waiting per queue, and the deficit after
  // the write must equal the specification's arithmetic, each charge subtracted
  // in turn with the floor at -2^25, which is the floor of the whole sum.
  logic [QN-1:0] entry_valid_q;
  longint entry_sum_q[QN];
  logic [7:0] entry_age_q[QN];
  logic held_valid_q;
  logic [QW-1:0] held_queue_q;
  longint held_sum_q;
  logic [7:0] apply_wait_q;
  logic stored_valid_q;
  logic [QW-1:0] stored_queue_q;
  logic [DW-1:0] stored_value_q;
  logic [DW-1:0] stored_before_q;
  logic [DW-1:0] stored_amount_q;
  logic [LW:0] stored_low_q;
  logic [DW-1:0] held_deficit;
  logic [DW-1:0] held_amount;
  logic [DW-1:0] held_result;
  logic [QN-1:0] entry_error;
  logic wait_over;
  logic pick_error;

  function automatic logic [DW-1:0] saturated(longint sum);
    return (sum > SUM_MAX) ? DW'(SUM_MAX) : DW'(sum);
  endfunction

  function automatic logic [DW-1:0] after_charges(logic [DW-1:0] deficit, longint sum);
    longint value;
    value = longint'($signed(deficit)) - sum;
    return (value < DEFICIT_FLOOR) ? DW'(DEFICIT_FLOOR) : DW'(value);
  endfunction

  assign held_deficit = q_deficit[held_queue_q*DW+:DW];
  assign held_amount = saturated(held_sum_q);
  assign held_result = after_charges(held_deficit, held_sum_q);
  assign pick_error = pick_load && !entry_valid_q[pick_queue];

  // an occupied entry is taken after those between the last one taken and itself,
  // each holding the apply stage at most APPLY_WAIT + 2 cycles
  always_comb begin
    wait_over = apply_wait_q > 8'(APPLY_WAIT);
    for (int q = 0; q < QN; q++) begin
      logic [QW-1:0] ahead;
      int wait_left;
      entry_error[q] = pend_valid_q[q] != entry_valid_q[q] ||
                       pend_amount[q*DW+:DW] != (entry_valid_q[q] ? saturated(entry_sum_q[q]) : '0);
      ahead = q[QW-1:0] - pick_last_q - 1'b1;
      wait_left = int'(entry_age_q[q]) + (APPLY_WAIT + 2) * int'(ahead) +
                  (apply_valid_q ? APPLY_WAIT + 1 - int'(apply_wait_q) : 0);
      if (entry_valid_q[q] && (entry_age_q[q] > 8'(ENTRY_WAIT) || wait_left > ENTRY_WAIT)) wait_over = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      for (int q = 0; q < QN; q++) begin
        entry_sum_q[q] <= 0;
        entry_age_q[q] <= '0;
      end
      held_valid_q <= 1'b0;
      held_queue_q <= '0;
      held_sum_q <= 0;
      apply_wait_q <= '0;
      stored_valid_q <= 1'b0;
      stored_queue_q <= '0;
      stored_value_q <= '0;
      stored_before_q <= '0;
      stored_amount_q <= '0;
      stored_low_q <= '0;
    end else begin
      for (int q = 0; q < QN; q++) begin
        if (entry_valid_q[q] && entry_age_q[q] != 8'hff) entry_age_q[q] <= entry_age_q[q] + 8'd1;
      end
      if (!apply_valid_q || apply_valid) apply_wait_q <= '0;
      else if (apply_wait_q != 8'hff) apply_wait_q <= apply_wait_q + 8'd1;

      if (pick_load) begin
        entry_valid_q[pick_queue] <= 1'b0;
        entry_sum_q[pick_queue] <= 0;
        held_valid_q <= entry_valid_q[pick_queue];
        held_queue_q <= pick_queue;
        held_sum_q <= entry_sum_q[pick_queue];
      end else if (apply_valid) begin
        held_valid_q <= 1'b0;
      end

      // a charge joins its queue's waiting sum, or starts one as the entry is taken
      if (charge_valid) begin
        entry_valid_q[charge_queue] <= 1'b1;
        if (!entry_valid_q[charge_queue] || (pick_load && pick_queue == charge_queue)) begin
          entry_sum_q[charge_queue] <= longint'(charge_cycles);
          entry_age_q[charge_queue] <= '0;
        end else begin
          entry_sum_q[charge_queue] <= entry_sum_q[charge_queue] + longint'(charge_cycles);
        end
      end

      // the result is due in the deficit two cycles after the apply
      stored_valid_q <= apply_valid;
      if (apply_valid) begin
        stored_queue_q <= held_queue_q;
        stored_value_q <= held_result;
        stored_before_q <= held_deficit;
        stored_amount_q <= held_amount;
        stored_low_q <= {1'b0, held_deficit[LW-1:0]} - {1'b0, held_amount[LW-1:0]};
      end
    end
  end

  // the value written by the charge path lands in the cycle after the write stage
  logic check_valid_q;
  logic [QW-1:0] check_queue_q;
  logic [DW-1:0] check_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
      check_queue_q <= '0;
      check_value_q <= '0;
    end else begin
      check_valid_q <= stored_valid_q;
      check_queue_q <= stored_queue_q;
      check_value_q <= stored_value_q;
    end
  end

  a_charge_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid_q |-> (write_select_q & visit_write) == '0)
  else $error("sched: a visit wrote a deficit in the cycle its charge was written");

  a_charge_pick :
  assert property (@(posedge clk) disable iff (!rst_n) !pick_error)
  else $error("sched: the apply stage took an empty charge entry");

  a_charge_held :
  assert property (@(posedge clk) disable iff (!rst_n) entry_error == '0)
  else $error("sched: a queue's waiting charge differs from the saturated sum of its charges");

  a_charge_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
    (apply_valid_q == held_valid_q) &&
    (!held_valid_q || (apply_select_q == QN'(1) << held_queue_q && apply_amount_q == held_amount)) &&
    (!apply_valid || (visit_write & apply_select_q) == '0) &&
    (!stored_valid_q || (write_valid_q && write_select_q == QN'(1) << stored_queue_q)))
  else $error("sched: a charge was applied to another queue, with another amount or twice");

  a_charge_split :
  assert property (@(posedge clk) disable iff (!rst_n)
    stored_valid_q |-> write_high_q == stored_before_q[DW-1:LW] &&
                       write_amount_q == stored_amount_q[DW-1:LW] &&
                       {write_borrow_q, write_low_q} == stored_low_q)
  else $error("sched: the write stage does not hold the deficit and charge read at the apply");

  a_charge_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_valid_q |-> q_deficit[check_queue_q*DW+:DW] == check_value_q)
  else $error("sched: a deficit after its charges differs from subtracting each with the floor");

  a_charge_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !wait_over)
  else $error("sched: a charge waited more than %0d cycles in its queue's entry or %0d in the apply stage",
              ENTRY_WAIT, APPLY_WAIT);

endmodule

bind rsy_sched_drr rsy_sched_drr_chk #(
  .QN(RSY_QUEUES),
  .QW(RSY_QW),
  .CW(RSY_CHARGE_W),
  .DW(RSY_DEFICIT_W)
) u_drr_chk (
  .*
);

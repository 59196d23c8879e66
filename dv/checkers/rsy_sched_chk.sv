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
  input logic [JS-1:0] sched_slot_kill
);

  localparam int PROGRESS_CYCLES = 4 * QN + 4;

  // eligible: ready at every visit and covered by one quantum
  logic [QN-1:0] eligible;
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
                    ({{(UW + 1 - NW) {1'b0}}, charge} <= {1'b0, cand_q_quantum[q*UW+:UW]});
      disp_onehot[q] = sched_disp_valid && (sched_disp_queue == q[QW-1:0]);
    end
  end

  assign ar_fire = sched_ar_valid && pref_sched_ar_ready;

  // dispatches of each queue p since queue q last dispatched or became eligible
  logic [1:0] since [QN][QN];
  logic [QN-1:0] bound_hit;
  logic [7:0] wait_cycles [QN];
  logic [QN-1:0] wait_over;
  logic turn_q;
  logic [JS-1:0] slot_valid_prev_q;
  logic [QN-1:0] read_open_q;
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
      end

      if (sched_disp_valid) begin
        turn_q <= !turn_q;
      end
      slot_valid_prev_q <= sched_slot_valid;
    end
  end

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
  .sched_slot_kill    (sched_slot_kill)
);

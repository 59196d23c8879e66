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
  lkp_charge_cycles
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
  reg [JS-1:0] charged_q;
  reg [QN*UW-1:0] quantum_q;
  reg turn_q;
  reg [JS-1:0] slot_valid_prev_q;
  reg ar_stall_q;
  reg [RSY_AXI_IDW-1:0] ar_id_prev_q;
  reg [AW-1:0] ar_addr_prev_q;
  reg [1:0] since_q[0:QN*QN-1];
  reg [7:0] wait_q[0:QN-1];

  wire ar_fire;
  wire [QW-1:0] ar_queue;
  reg [QN-1:0] eligible;
  reg [QN-1:0] disp_onehot;
  reg bound_hit;
  reg wait_over;
  integer q;
  integer p;

  assign ar_fire = sched_ar_valid && pref_sched_ar_ready;
  assign ar_queue = sched_ar_id[QW-1:0];

  always @(*) begin
    for (q = 0; q < QN; q = q + 1) begin
      eligible[q] = cand_q_enable[q] && !cand_q_drain[q] && !cand_q_halt[q] &&
                    !dut.q_desc_halt[q] && dut.q_held[q] && !dut.abort_pending_q[q] &&
                    !cand_q_abort[q] && !dut.q_deficit[q*DW+DW-1] &&
                    ((!dut.q_struct_ok[q] || !cand_q_quota_fits[q]) ||
                     (cand_q_reserve_ok[q] &&
                      ({1'b0, dut.q_nbins[q*NW+:NW]} <= {1'b0, cand_q_quantum[q*UW+:UW]})));
      disp_onehot[q] = sched_disp_valid && (sched_disp_queue == q);
    end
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
      read_open_q <= {QN{1'b0}};
      read_beat_q <= {QN{1'b0}};
      done_seen_q <= {JS{1'b0}};
      charged_q <= {JS{1'b0}};
      turn_q <= 1'b0;
      slot_valid_prev_q <= {JS{1'b0}};
      ar_stall_q <= 1'b0;
      ar_id_prev_q <= {RSY_AXI_IDW{1'b0}};
      ar_addr_prev_q <= {AW{1'b0}};
      for (q = 0; q < QN; q = q + 1) begin
        wait_q[q] <= 8'd0;
        for (p = 0; p < QN; p = p + 1) begin
          since_q[q*QN+p] <= 2'd0;
        end
      end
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

      for (p = 0; p < JS; p = p + 1) begin
        if (sched_disp_valid && sched_disp_slot == p) begin
          done_seen_q[p] <= 1'b0;
          charged_q[p] <= 1'b0;
        end else begin
          if (cand_job_done[p]) begin
            done_seen_q[p] <= 1'b1;
          end
          if (lkp_charge_valid && lkp_charge_slot == p) begin
            charged_q[p] <= 1'b1;
          end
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

  always @(posedge clk) begin
    quantum_q <= cand_q_quantum;
  end

  // environment: the router, register bank and job-slot users keep their protocols
  always @(*) begin
    if (started_q) begin
      assume (cand_q_quantum == quantum_q);
      assume (!rtn_desc_valid || (read_open_q[rtn_desc_queue] &&
                                  (rtn_desc_last == (read_beat_q[rtn_desc_queue] == RSY_DESC_BEATS - 1))));
      assume ((cand_q_ring_reset & ~(~cand_q_enable & sched_q_idle)) == {QN{1'b0}});
      assume ((cand_job_done & ~(sched_slot_valid & ~done_seen_q)) == {JS{1'b0}});
      assume (!lkp_charge_valid || (sched_slot_valid[lkp_charge_slot] && !charged_q[lkp_charge_slot]));
    end
  end

`ifdef RSY_FORMAL_DRR
  // scheduler proofs: short spectra, no aborts, resets, halts or read errors, and
  // the ring registers, enable, drain and quanta held after reset
  localparam SHORT_W = 10;
  reg [QN-1:0] enable_q;
  reg [QN-1:0] drain_q;
  reg [QN*AW-1:0] base_q;
  reg [QN*RSY_DSIZE_W-1:0] size_q;
  reg [QN*RSY_DPTR_W-1:0] tail_q;
  reg [QN*RSY_QUOTA_W-1:0] quota_q;

  always @(posedge clk) begin
    enable_q <= cand_q_enable;
    drain_q  <= cand_q_drain;
    base_q   <= cand_q_desc_base;
    size_q   <= cand_q_desc_size;
    tail_q   <= cand_q_desc_tail;
    quota_q  <= cand_q_quota;
  end

  always @(*) begin
    for (q = 0; q < QN; q = q + 1) begin
      assume (cand_q_quantum[q*UW+SHORT_W+:UW-SHORT_W] == {(UW - SHORT_W) {1'b0}});
    end
    assume (rtn_desc_data[RSY_DW_NBINS*32+SHORT_W+:32-SHORT_W] == {(32 - SHORT_W) {1'b0}});
    assume (rtn_desc_data[RSY_AXI_DW-1:RSY_DW_BEAM_DM*32] ==
            {(RSY_AXI_DW - RSY_DW_BEAM_DM * 32) {1'b0}});
    assume (lkp_charge_cycles[RSY_CHARGE_W-1:8] == {(RSY_CHARGE_W - 8) {1'b0}});
    assume (cand_q_abort == {QN{1'b0}});
    assume (cand_q_ring_reset == {QN{1'b0}});
    assume (cand_q_halt == {QN{1'b0}});
    assume (!rtn_desc_error);
    if (started_q) begin
      assume (cand_q_enable == enable_q);
      assume (cand_q_drain == drain_q);
      assume (cand_q_desc_base == base_q);
      assume (cand_q_desc_size == size_q);
      assume (cand_q_desc_tail == tail_q);
      assume (cand_q_quota == quota_q);
    end
  end

  always @(*) begin
    if (rst_n) begin
      assert (!bound_hit);
      assert (!wait_over);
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

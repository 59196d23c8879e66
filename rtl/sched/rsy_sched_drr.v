module rsy_sched_drr (
  clk,
  rst_n,
  q_enable,
  q_drain,
  q_halt,
  q_abort,
  q_abort_pending,
  q_ring_reset,
  q_held,
  q_outstanding,
  q_ring_empty,
  q_struct_ok,
  q_nbins,
  q_nbins_write,
  first_nbins,
  q_quantum,
  q_quota_fits,
  q_reserve_ok,
  slot_free,
  charge_valid,
  charge_queue,
  charge_cycles,
  visit_valid,
  visit_select,
  visit_take,
  visit_invalid,
  disp_commit,
  disp_cancel,
  disp_queue,
  disp_select,
  q_deficit
);
  `include "rsy_params.vh"

  localparam QN = RSY_QUEUES;
  localparam QW = RSY_QW;
  localparam DW = RSY_DEFICIT_W;
  localparam NW = RSY_NBINS_W;
  localparam UW = RSY_QUANTUM_W;
  localparam CW = RSY_CHARGE_W;
  localparam LW = DW / 2;
  localparam [DW-1:0] DEFICIT_MIN = {1'b1, {(DW - 1) {1'b0}}};
  localparam [DW-1:0] HEADROOM = 1 << 23;

  input wire clk;
  input wire rst_n;

  input wire [QN-1:0] q_enable;
  input wire [QN-1:0] q_drain;
  input wire [QN-1:0] q_halt;
  input wire [QN-1:0] q_abort;
  input wire [QN-1:0] q_abort_pending;
  input wire [QN-1:0] q_ring_reset;
  input wire [QN-1:0] q_held;
  input wire [QN-1:0] q_outstanding;
  input wire [QN-1:0] q_ring_empty;
  input wire [QN-1:0] q_struct_ok;
  input wire [QN*NW-1:0] q_nbins;
  input wire [QN-1:0] q_nbins_write;
  input wire [NW-1:0] first_nbins;
  input wire [QN*UW-1:0] q_quantum;
  input wire [QN-1:0] q_quota_fits;
  input wire [QN-1:0] q_reserve_ok;
  input wire slot_free;

  input wire charge_valid;
  input wire [QW-1:0] charge_queue;
  input wire [CW-1:0] charge_cycles;

  output wire visit_valid;
  output wire [QN-1:0] visit_select;
  output wire visit_take;
  output wire visit_invalid;
  output wire disp_commit;
  output wire disp_cancel;
  output wire [QW-1:0] disp_queue;
  output wire [QN-1:0] disp_select;
  output wire [QN*DW-1:0] q_deficit;

  wire [QN*DW-1:0] deficit;
  wire [DW-1:0] write_value;
  wire [DW-1:0] visit_deficit;

  // visit stage 0: pick the queue and read its state
  reg [QW-1:0] visit_ptr_q;
  reg [UW-1:0] pre_quantum_q;
  reg [NW-1:0] pre_nbins_q;
  reg v1_valid_q;
  reg [QW-1:0] v1_queue_q;
  reg [DW-1:0] v1_deficit_q;
  reg [UW-1:0] v1_quantum_q;
  reg [DW-1:0] v1_margin_q;
  reg v1_held_q;

  reg v2_valid_q;
  reg [QW-1:0] v2_queue_q;
  reg [QN-1:0] v2_select_q;
  reg [DW-1:0] v2_deficit_q;
  reg [DW-1:0] v2_sum_q;
  reg [DW:0] v2_net_q;
  reg v2_invalid_q;
  reg v2_held_q;

  reg d_valid_q;
  reg [QW-1:0] d_queue_q;
  reg [QN-1:0] d_select_q;
  reg [DW-1:0] d_deficit_q;

  wire flush;
  wire visit_open;
  wire visit_start;
  wire [QW-1:0] visit_ptr_next;

  assign visit_open = slot_free && !d_valid_q;
  assign visit_start = visit_open && !flush;

  assign visit_ptr_next = flush ? v2_queue_q + 1'b1 : visit_ptr_q + {{(QW - 1) {1'b0}}, visit_start};

  // visit stage 1: add the quantum, saturating at quantum + 2^23, and find the charge
  wire v1_over;
  wire [DW-1:0] v1_quantum_ext;
  wire [DW-1:0] v1_sum;
  wire [DW:0] v1_net;
  wire v1_invalid;
  reg [QN-1:0] v1_select;
  integer index;

  assign v1_over = !v1_deficit_q[DW-1] && (v1_deficit_q > HEADROOM);
  assign v1_quantum_ext = {{(DW - UW) {1'b0}}, v1_quantum_q};
  assign v1_invalid = !(|(q_struct_ok & v1_select)) || !(|(q_quota_fits & v1_select));
  assign v1_sum = v1_over ? (v1_quantum_ext + HEADROOM) : (v1_deficit_q + v1_quantum_ext);

  // The sum less the bins is formed beside the sum, from the quantum less the bins
  // taken at stage 0, and is used unless the job is invalid and charges nothing.
  assign v1_net = v1_over ? ({v1_margin_q[DW-1], v1_margin_q} + {1'b0, HEADROOM})
                          : ({v1_deficit_q[DW-1], v1_deficit_q} + {v1_margin_q[DW-1], v1_margin_q});

  always @(*) begin
    v1_select = {QN{1'b0}};
    for (index = 0; index < QN; index = index + 1) begin
      if (v1_queue_q == index[QW-1:0]) begin
        v1_select[index] = 1'b1;
      end
    end
  end

  // visit stage 2: classify and decide
  wire sel_enable;
  wire sel_drain;
  wire sel_halt;
  wire sel_abort;
  wire sel_held;
  wire sel_outstanding;
  wire sel_ring_empty;
  wire sel_reserve_ok;
  wire v2_invalid;
  wire v2_ready;
  wire v2_empty;
  wire [DW:0] v2_diff;
  wire v2_take;
  wire v2_positive;
  reg [DW-1:0] v2_next;

  // stage 2 reads queue state registered one cycle earlier, to keep the input
  // delay off the subtract. An abort in that cycle still cancels at dispatch.
  reg [QN-1:0] enable_q;
  reg [QN-1:0] drain_q;
  reg [QN-1:0] halt_q;
  reg [QN-1:0] abort_q;
  reg [QN-1:0] held_q;
  reg [QN-1:0] outstanding_q;
  reg [QN-1:0] ring_empty_q;
  reg [QN-1:0] reserve_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= {QN{1'b0}};
      drain_q <= {QN{1'b0}};
      halt_q <= {QN{1'b0}};
      abort_q <= {QN{1'b0}};
      held_q <= {QN{1'b0}};
      outstanding_q <= {QN{1'b0}};
      ring_empty_q <= {QN{1'b0}};
      reserve_ok_q <= {QN{1'b0}};
    end else begin
      enable_q <= q_enable;
      drain_q <= q_drain;
      halt_q <= q_halt;
      abort_q <= q_abort | q_abort_pending;
      held_q <= q_held & ~q_abort;
      outstanding_q <= q_outstanding;
      ring_empty_q <= q_ring_empty;
      reserve_ok_q <= q_reserve_ok;
    end
  end

  assign sel_enable = |(enable_q & v2_select_q);
  assign sel_drain = |(drain_q & v2_select_q);
  assign sel_halt = |(halt_q & v2_select_q);
  assign sel_abort = |(abort_q & v2_select_q);
  assign sel_held = |(held_q & v2_select_q);
  assign sel_outstanding = |(outstanding_q & v2_select_q);
  assign sel_ring_empty = |(ring_empty_q & v2_select_q);
  assign sel_reserve_ok = |(reserve_ok_q & v2_select_q);

  assign v2_invalid = v2_invalid_q;
  // a descriptor that lands after stage 0 waits for the next visit, because its bins
  // were not sampled with the deficit
  assign v2_ready = sel_enable && !sel_drain && !sel_halt && !sel_abort && sel_held && v2_held_q &&
                    (v2_invalid || sel_reserve_ok);
  assign v2_empty = sel_enable && !sel_held && !sel_outstanding && sel_ring_empty;
  // the charged difference comes from stage 1, so the take decision starts at a flop
  assign v2_diff = v2_invalid_q ? {v2_sum_q[DW-1], v2_sum_q} : v2_net_q;
  assign v2_take = v2_valid_q && v2_ready && !v2_diff[DW];
  assign v2_positive = !v2_deficit_q[DW-1] && (v2_deficit_q != {DW{1'b0}});

  always @(*) begin
    if (v2_ready) begin
      v2_next = v2_sum_q;
    end else if (v2_empty && v2_positive) begin
      v2_next = {DW{1'b0}};
    end else begin
      v2_next = v2_deficit_q;
    end
  end

  assign flush = v2_take;

  // dispatch stage: an abort or ring reset in this cycle cancels it
  wire d_block;

  assign d_block = |(d_select_q & (q_abort | q_abort_pending | q_ring_reset | ~q_held));
  assign disp_commit = d_valid_q && !d_block;
  assign disp_cancel = d_valid_q && d_block;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_ptr_q <= {QW{1'b0}};
      pre_quantum_q <= {UW{1'b0}};
      pre_nbins_q <= {NW{1'b0}};
      v1_valid_q <= 1'b0;
      v1_queue_q <= {QW{1'b0}};
      v1_deficit_q <= {DW{1'b0}};
      v1_quantum_q <= {UW{1'b0}};
      v1_margin_q <= {DW{1'b0}};
      v1_held_q <= 1'b0;
      v2_valid_q <= 1'b0;
      v2_queue_q <= {QW{1'b0}};
      v2_select_q <= {QN{1'b0}};
      v2_deficit_q <= {DW{1'b0}};
      v2_sum_q <= {DW{1'b0}};
      v2_net_q <= {(DW + 1) {1'b0}};
      v2_invalid_q <= 1'b0;
      v2_held_q <= 1'b0;
      d_valid_q <= 1'b0;
      d_queue_q <= {QW{1'b0}};
      d_select_q <= {QN{1'b0}};
      d_deficit_q <= {DW{1'b0}};
    end else begin
      visit_ptr_q <= visit_ptr_next;

      // The quantum and bins are taken a cycle ahead, at the next pointer, so
      // that no select stands in front of the margin subtract. Bins written in
      // that cycle are taken from the descriptor beat.
      pre_quantum_q <= q_quantum[visit_ptr_next*UW+:UW];
      pre_nbins_q <= q_nbins_write[visit_ptr_next] ? first_nbins : q_nbins[visit_ptr_next*NW+:NW];

      // stage 1 loads every cycle and is read only while valid, which keeps the
      // slot state off the enables
      v1_valid_q <= visit_start;
      v1_queue_q <= visit_ptr_q;
      v1_deficit_q <= visit_deficit;
      v1_quantum_q <= pre_quantum_q;
      v1_margin_q <= {{(DW - UW) {1'b0}}, pre_quantum_q} - {{(DW - NW) {1'b0}}, pre_nbins_q};
      v1_held_q <= q_held[visit_ptr_q];

      v2_valid_q <= v1_valid_q && !flush;
      if (v1_valid_q) begin
        v2_queue_q <= v1_queue_q;
        v2_select_q <= v1_select;
        v2_deficit_q <= v1_deficit_q;
        v2_sum_q <= v1_sum;
        v2_net_q <= v1_net;
        v2_invalid_q <= v1_invalid;
        v2_held_q <= v1_held_q;
      end

      d_valid_q <= v2_take;
      if (v2_take) begin
        d_queue_q   <= v2_queue_q;
        d_select_q  <= v2_select_q;
        d_deficit_q <= v2_diff[DW-1:0];
      end
    end
  end

  // Charges wait in one entry per queue, and a charge that finds its queue's
  // entry occupied is added to it, saturating at 2^26 - 1. Subtracting the sum
  // once gives the same deficit as subtracting each charge in turn, because the
  // saturated sum already reaches the floor from any deficit. The apply stage
  // takes one entry, picked round-robin, when it is empty, reads and subtracts,
  // and the write stage stores the result. The apply stage holds its charge
  // while the queue is in the visit pipeline or being written, because a visit
  // would overwrite the deficit with its own copy, and it retries every cycle so
  // that it meets the one free cycle per round when the visits stream. A visit
  // that reads the queue in the write cycle takes the written value instead.
  wire [QN-1:0] pend_valid_q;
  wire [QN*DW-1:0] pend_amount;
  reg [QW-1:0] pick_last_q;
  reg apply_valid_q;
  reg [QN-1:0] apply_select_q;
  reg [DW-1:0] apply_amount_q;
  reg write_valid_q;
  reg [QN-1:0] write_select_q;
  reg [DW-LW-1:0] write_high_q;
  reg [DW-LW-1:0] write_amount_q;
  reg [LW-1:0] write_low_q;
  reg write_borrow_q;
  reg [QN-1:0] busy;
  reg [DW-1:0] apply_value;
  reg [QW-1:0] pick_queue;
  reg [QW-1:0] pick_index;
  reg [DW-1:0] pick_amount;
  wire pick_valid;
  wire pick_load;
  wire [QN-1:0] pick_take;
  wire [QN-1:0] charge_select;
  wire apply_valid;
  wire [LW:0] apply_low;
  wire [DW-LW+1:0] write_high;

  always @(*) begin
    busy = v2_valid_q ? v2_select_q : {QN{1'b0}};
    if (d_valid_q) begin
      busy = busy | d_select_q;
    end
    if (write_valid_q) begin
      busy = busy | write_select_q;
    end
    for (index = 0; index < QN; index = index + 1) begin
      if ((visit_open && (visit_ptr_q == index[QW-1:0])) ||
          (v1_valid_q && (v1_queue_q == index[QW-1:0]))) begin
        busy[index] = 1'b1;
      end
    end
  end

  // apply, unless the queue is in the visit pipeline
  assign apply_valid = apply_valid_q && !(|(apply_select_q & busy));

  // pick: the first waiting queue after the last one taken
  always @(*) begin
    pick_queue = pick_last_q;
    for (index = QN; index > 0; index = index - 1) begin
      pick_index = pick_last_q + index[QW-1:0];
      if (pend_valid_q[pick_index]) begin
        pick_queue = pick_index;
      end
    end
  end

  always @(*) begin
    pick_amount = {DW{1'b0}};
    for (index = 0; index < QN; index = index + 1) begin
      if (pick_queue == index[QW-1:0]) begin
        pick_amount = pend_amount[index*DW+:DW];
      end
    end
  end

  assign pick_valid = |pend_valid_q;
  assign pick_load = pick_valid && !apply_valid_q;
  assign pick_take = pick_load ? ({{(QN - 1) {1'b0}}, 1'b1} << pick_queue) : {QN{1'b0}};
  assign charge_select = charge_valid ? ({{(QN - 1) {1'b0}}, 1'b1} << charge_queue) : {QN{1'b0}};

  always @(*) begin
    apply_value = {DW{1'b0}};
    for (index = 0; index < QN; index = index + 1) begin
      if (apply_select_q[index]) begin
        apply_value = apply_value | deficit[index*DW+:DW];
      end
    end
  end

  // The subtract is split after bit LW, with the borrow registered between the
  // stages, so that neither stage holds the whole carry chain. The high half
  // can only fall, so the floor is the one saturation.
  assign apply_low = {1'b0, apply_value[LW-1:0]} - {1'b0, apply_amount_q[LW-1:0]};
  assign write_high = {{2{write_high_q[DW-LW-1]}}, write_high_q} - {2'b00, write_amount_q}
                    - {{(DW - LW + 1) {1'b0}}, write_borrow_q};
  assign write_value = (write_high[DW-LW+1:DW-LW-1] != 3'b000 && write_high[DW-LW+1:DW-LW-1] != 3'b111)
                     ? DEFICIT_MIN : {write_high[DW-LW-1:0], write_low_q};

  // a visit that reads the queue being written takes the new value
  assign visit_deficit = (write_valid_q && write_select_q[visit_ptr_q]) ? write_value
                                                                        : deficit[visit_ptr_q*DW+:DW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_last_q <= {QW{1'b0}};
      apply_valid_q <= 1'b0;
      apply_select_q <= {QN{1'b0}};
      apply_amount_q <= {DW{1'b0}};
      write_valid_q <= 1'b0;
      write_select_q <= {QN{1'b0}};
      write_high_q <= {(DW - LW) {1'b0}};
      write_amount_q <= {(DW - LW) {1'b0}};
      write_low_q <= {LW{1'b0}};
      write_borrow_q <= 1'b0;
    end else begin
      if (!apply_valid_q) begin
        apply_valid_q <= pick_valid;
      end else if (apply_valid) begin
        apply_valid_q <= 1'b0;
      end
      if (pick_load) begin
        pick_last_q <= pick_queue;
        apply_select_q <= pick_take;
        apply_amount_q <= pick_amount;
      end

      write_valid_q <= apply_valid;
      write_select_q <= apply_select_q;
      write_high_q <= apply_value[DW-1:LW];
      write_amount_q <= apply_amount_q[DW-1:LW];
      write_low_q <= apply_low[LW-1:0];
      write_borrow_q <= apply_low[LW];
    end
  end

  // waiting charges, one entry per queue
  genvar queue;
  generate
    for (queue = 0; queue < QN; queue = queue + 1) begin : g_pend
      reg valid_q;
      reg [LW-1:0] low_q;
      reg [DW-LW-1:0] high_q;
      reg carry_q;
      wire [LW:0] low_sum;
      wire [DW-LW:0] high_sum;
      wire [DW-LW:0] high_settled;
      wire full;

      // The sum is kept in two halves, with the carry out of the low half added
      // to the high half at the next charge or when the entry is taken, so that
      // neither add holds the whole carry chain. A high half that overflows
      // saturates the entry.
      assign low_sum = {1'b0, low_q} + {1'b0, charge_cycles[LW-1:0]};
      assign high_sum = {1'b0, high_q} + {{(DW - CW + 1) {1'b0}}, charge_cycles[CW-1:LW]}
                      + {{(DW - LW) {1'b0}}, carry_q};
      assign full = high_sum[DW-LW];
      assign high_settled = {1'b0, high_q} + {{(DW - LW) {1'b0}}, carry_q};

      // an empty entry is kept at zero, so a charge adds without a select
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          low_q   <= {LW{1'b0}};
          high_q  <= {(DW - LW) {1'b0}};
          carry_q <= 1'b0;
        end else if (charge_select[queue]) begin
          valid_q <= 1'b1;
          if (pick_take[queue]) begin
            low_q   <= charge_cycles[LW-1:0];
            high_q  <= {{(DW - CW) {1'b0}}, charge_cycles[CW-1:LW]};
            carry_q <= 1'b0;
          end else if (full) begin
            low_q   <= {LW{1'b1}};
            high_q  <= {(DW - LW) {1'b1}};
            carry_q <= 1'b0;
          end else begin
            low_q   <= low_sum[LW-1:0];
            high_q  <= high_sum[DW-LW-1:0];
            carry_q <= low_sum[LW];
          end
        end else if (pick_take[queue]) begin
          valid_q <= 1'b0;
          low_q   <= {LW{1'b0}};
          high_q  <= {(DW - LW) {1'b0}};
          carry_q <= 1'b0;
        end
      end

      assign pend_valid_q[queue] = valid_q;
      assign pend_amount[queue*DW+:DW] = high_settled[DW-LW] ? {DW{1'b1}} : {high_settled[DW-LW-1:0], low_q};
    end
  endgenerate

  // deficit registers, one writer per queue and cycle
  generate
    for (queue = 0; queue < QN; queue = queue + 1) begin : g_deficit
      reg [DW-1:0] value_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          value_q <= {DW{1'b0}};
        end else if (v2_valid_q && !v2_take && v2_select_q[queue]) begin
          value_q <= v2_next;
        end else if (disp_commit && d_select_q[queue]) begin
          value_q <= d_deficit_q;
        end else if (write_valid_q && write_select_q[queue]) begin
          value_q <= write_value;
        end
      end

      assign deficit[queue*DW+:DW] = value_q;
    end
  endgenerate

  assign visit_valid = v2_valid_q;
  assign visit_select = v2_select_q;
  assign visit_take = v2_take;
  assign visit_invalid = v2_invalid;
  assign disp_queue = d_queue_q;
  assign disp_select = d_select_q;
  assign q_deficit = deficit;

endmodule

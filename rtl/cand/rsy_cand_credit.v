module rsy_cand_credit (
  clk,
  rst_n,
  sched_disp_valid,
  sched_disp_slot,
  sched_disp_queue,
  sched_disp_quota,
  cmpl_valid,
  cmpl_slot,
  cmpl_queue,
  cand_q_quota,
  regs_q_cand_size,
  regs_q_cand_head,
  regs_q_cand_tail,
  cand_q_reserve_ok,
  cand_q_quota_fits
);
  `include "rsy_params.vh"

  localparam QN = RSY_QUEUES;
  localparam JS = RSY_JOB_SLOTS;
  localparam RES_W = RSY_QUOTA_W + 2;
  localparam USED_W = RSY_CPTR_W + 2;

  input wire clk;
  input wire rst_n;
  input wire sched_disp_valid;
  input wire sched_disp_slot;
  input wire [RSY_QW-1:0] sched_disp_queue;
  input wire [RSY_QUOTA_W-1:0] sched_disp_quota;
  input wire cmpl_valid;
  input wire cmpl_slot;
  input wire [RSY_QW-1:0] cmpl_queue;
  input wire [QN*RSY_QUOTA_W-1:0] cand_q_quota;
  input wire [QN*RSY_CSIZE_W-1:0] regs_q_cand_size;
  input wire [QN*RSY_CPTR_W-1:0] regs_q_cand_head;
  input wire [QN*RSY_CPTR_W-1:0] regs_q_cand_tail;
  output wire [QN-1:0] cand_q_reserve_ok;
  output wire [QN-1:0] cand_q_quota_fits;

  // reservation held by each job slot
  reg [RSY_QUOTA_W-1:0] slot_reserve_q[0:JS-1];

  integer slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < JS; slot = slot + 1) begin
        slot_reserve_q[slot] <= {RSY_QUOTA_W{1'b0}};
      end
    end else begin
      for (slot = 0; slot < JS; slot = slot + 1) begin
        if (sched_disp_valid && (sched_disp_slot == slot[0])) begin
          slot_reserve_q[slot] <= sched_disp_quota;
        end
      end
    end
  end

  // free space per queue, three stages after a dispatch
  genvar queue;
  generate
    for (queue = 0; queue < QN; queue = queue + 1) begin : g_queue
      reg [RES_W-1:0] reserved_q;
      reg [RSY_CPTR_W-1:0] occupied_q;
      reg [USED_W-1:0] used_q;
      reg fits_q;
      reg [2:0] settle_q;
      reg [RSY_QUOTA_W-1:0] quota_seen_q;
      reg [RSY_CSIZE_W-1:0] size_seen_q;
      reg [RSY_CPTR_W-1:0] head_seen_q;

      wire [RSY_QUOTA_W-1:0] quota;
      wire [RSY_CSIZE_W-1:0] size;
      wire [RSY_CPTR_W-1:0] head;
      wire [RSY_CPTR_W-1:0] tail;
      wire [USED_W:0] ring_records;
      wire [16:0] occupied_low;
      wire [15:0] occupied_high;
      wire [15:0] occupied_high_borrow;
      reg [RES_W-1:0] reserve_add_q;
      reg [RES_W-1:0] reserve_sub_q;
      reg [RES_W-1:0] release_q;
      wire changed;
      wire dispatch_here;

      assign quota = cand_q_quota[queue*RSY_QUOTA_W+:RSY_QUOTA_W];
      assign size = regs_q_cand_size[queue*RSY_CSIZE_W+:RSY_CSIZE_W];
      assign head = regs_q_cand_head[queue*RSY_CPTR_W+:RSY_CPTR_W];
      assign tail = regs_q_cand_tail[queue*RSY_CPTR_W+:RSY_CPTR_W];
      assign ring_records = {{USED_W{1'b0}}, 1'b1} << size;
      assign dispatch_here = sched_disp_valid && (sched_disp_queue == queue);
      assign changed = (quota != quota_seen_q) || (size != size_seen_q) || (head != head_seen_q);

      // tail minus head with a borrow select at bit 16
      assign occupied_low = {1'b0, tail[15:0]} - {1'b0, head[15:0]};
      assign occupied_high = tail[31:16] - head[31:16];
      assign occupied_high_borrow = tail[31:16] - head[31:16] - 16'd1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reserved_q <= {RES_W{1'b0}};
          occupied_q <= {RSY_CPTR_W{1'b0}};
          reserve_add_q <= {RES_W{1'b0}};
          reserve_sub_q <= {RES_W{1'b0}};
          release_q <= {RES_W{1'b0}};
          used_q <= {USED_W{1'b0}};
          fits_q <= 1'b0;
          settle_q <= 3'b000;
          quota_seen_q <= {RSY_QUOTA_W{1'b0}};
          size_seen_q <= {RSY_CSIZE_W{1'b0}};
          head_seen_q <= {RSY_CPTR_W{1'b0}};
        end else begin
          // dispatch and release are registered per queue before they reach the sum
          reserve_add_q <= dispatch_here ? {2'b00, sched_disp_quota} : {RES_W{1'b0}};
          reserve_sub_q <= (cmpl_valid && (cmpl_queue == queue)) ? {2'b00, slot_reserve_q[cmpl_slot]}
                                                                 : {RES_W{1'b0}};
          // the release waits a cycle more, to land with CAND_TAIL, which
          // shows a completion two cycles after it
          release_q <= reserve_sub_q;
          reserved_q <= reserved_q + reserve_add_q - release_q;
          // the ring occupancy takes a stage of its own, and lands with the release of
          // the reservation of the same completion
          occupied_q <= {occupied_low[16] ? occupied_high_borrow : occupied_high, occupied_low[15:0]};
          used_q <= {2'b00, occupied_q} + {{(USED_W - RES_W) {1'b0}}, reserved_q};
          fits_q <= ({1'b0, used_q} + {{(USED_W + 1 - RSY_QUOTA_W) {1'b0}}, quota}) <= ring_records;
          settle_q <= {settle_q[1:0], dispatch_here || changed};
          quota_seen_q <= quota;
          size_seen_q <= size;
          head_seen_q <= head;
        end
      end

      // a dispatch or a register change hides the answer until the pipeline has caught up
      assign cand_q_reserve_ok[queue] = fits_q && !changed && (settle_q == 3'b000);
      assign cand_q_quota_fits[queue] = ({{(USED_W + 1 - RSY_QUOTA_W) {1'b0}}, quota} <= ring_records);
    end
  endgenerate

endmodule

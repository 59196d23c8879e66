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
  localparam USED_W = RES_W + 1;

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

  // free space per queue, four stages after a dispatch
  genvar queue;
  generate
    for (queue = 0; queue < QN; queue = queue + 1) begin : g_queue
      reg [RES_W-1:0] reserved_q;
      reg [RES_W-1:0] reserve_add_q;
      reg [RES_W-1:0] reserve_delta_q;
      reg [RES_W-1:0] reserve_sub_q;
      reg [RES_W-1:0] release_q;
      reg [16:0] occupied_low_q;
      reg [15:0] occupied_high_q;
      reg [RSY_CPTR_W-1:0] occupied_q;
      reg [USED_W-1:0] used_q;
      reg used_large_q;
      reg fits_q;
      reg [3:0] settle_q;
      reg [RSY_QUOTA_W-1:0] quota_seen_q;
      reg [RSY_CSIZE_W-1:0] size_seen_q;
      reg [RSY_CPTR_W-1:0] head_seen_q;

      wire [RSY_QUOTA_W-1:0] quota;
      wire [RSY_CSIZE_W-1:0] size;
      wire [RSY_CPTR_W-1:0] head;
      wire [RSY_CPTR_W-1:0] tail;
      wire [USED_W:0] ring_records;
      wire changed;
      wire dispatch_here;

      assign quota = cand_q_quota[queue*RSY_QUOTA_W+:RSY_QUOTA_W];
      assign size = regs_q_cand_size[queue*RSY_CSIZE_W+:RSY_CSIZE_W];
      assign head = regs_q_cand_head[queue*RSY_CPTR_W+:RSY_CPTR_W];
      assign tail = regs_q_cand_tail[queue*RSY_CPTR_W+:RSY_CPTR_W];
      assign ring_records = {{USED_W{1'b0}}, 1'b1} << size;
      assign dispatch_here = sched_disp_valid && (sched_disp_queue == queue);
      assign changed = (quota != quota_seen_q) || (size != size_seen_q) || (head != head_seen_q);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reserved_q <= {RES_W{1'b0}};
          reserve_add_q <= {RES_W{1'b0}};
          reserve_delta_q <= {RES_W{1'b0}};
          reserve_sub_q <= {RES_W{1'b0}};
          release_q <= {RES_W{1'b0}};
          occupied_low_q <= 17'd0;
          occupied_high_q <= 16'd0;
          occupied_q <= {RSY_CPTR_W{1'b0}};
          used_q <= {USED_W{1'b0}};
          used_large_q <= 1'b0;
          fits_q <= 1'b0;
          settle_q <= 4'b0000;
          quota_seen_q <= {RSY_QUOTA_W{1'b0}};
          size_seen_q <= {RSY_CSIZE_W{1'b0}};
          head_seen_q <= {RSY_CPTR_W{1'b0}};
        end else begin
          // A dispatch and a release are registered per queue and then meet in one
          // registered difference, so the running sum adds two operands only.
          reserve_add_q <= dispatch_here ? {2'b00, sched_disp_quota} : {RES_W{1'b0}};
          reserve_sub_q <= (cmpl_valid && (cmpl_queue == queue)) ? {2'b00, slot_reserve_q[cmpl_slot]}
                                                                 : {RES_W{1'b0}};
          release_q <= reserve_sub_q;
          reserve_delta_q <= reserve_add_q - release_q;
          reserved_q <= reserved_q + reserve_delta_q;

          // The occupancy takes two stages, the halves and then the borrow, and lands
          // with the release of the same completion, which shows in CAND_TAIL two
          // cycles after it.
          occupied_low_q <= {1'b0, tail[15:0]} - {1'b0, head[15:0]};
          occupied_high_q <= tail[31:16] - head[31:16];
          occupied_q <= {occupied_high_q - {15'd0, occupied_low_q[16]}, occupied_low_q[15:0]};

          // An occupancy beyond the largest ring never fits, so only its low bits are added.
          used_q <= {{(USED_W - RES_W) {1'b0}}, occupied_q[RES_W-1:0]}
                  + {{(USED_W - RES_W) {1'b0}}, reserved_q};
          used_large_q <= (occupied_q[RSY_CPTR_W-1:RES_W] != {(RSY_CPTR_W - RES_W) {1'b0}});
          fits_q <= !used_large_q
                 && (({1'b0, used_q} + {{(USED_W + 1 - RSY_QUOTA_W) {1'b0}}, quota}) <= ring_records);
          settle_q <= {settle_q[2:0], dispatch_here || changed};
          quota_seen_q <= quota;
          size_seen_q <= size;
          head_seen_q <= head;
        end
      end

      // a dispatch or a register change hides the answer until the pipeline has caught up
      assign cand_q_reserve_ok[queue] = fits_q && !changed && (settle_q == 4'b0000);
      assign cand_q_quota_fits[queue] = ({{(USED_W + 1 - RSY_QUOTA_W) {1'b0}}, quota} <= ring_records);
    end
  endgenerate

endmodule

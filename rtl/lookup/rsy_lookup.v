module rsy_lookup (
  clk,
  rst_n,
  sched_slot_valid,
  sched_slot_nbins,
  sched_slot_kill,
  pref_ring_alloc,
  pref_ring_landed,
  pref_ring_first,
  pref_ring_rdptr,
  lkp_ring_release,
  lkp_rd_valid,
  lkp_rd_word,
  pref_rd_grant,
  pref_rd_dvalid,
  pref_rd_data,
  cand_credit_return,
  lkp_term_valid,
  lkp_term_slot,
  lkp_term_bin,
  lkp_term_last,
  lkp_term_nodata,
  lkp_term_data,
  lkp_charge_valid,
  lkp_charge_slot,
  lkp_charge_cycles,
  lkp_count_busy,
  lkp_count_stall_lane,
  lkp_count_stall_credit
);
  `include "rsy_params.vh"

  localparam JS = RSY_JOB_SLOTS;
  localparam H = RSY_H;
  localparam F = RSY_LOG2H;
  localparam PW = RSY_P_W;
  localparam RS = RSY_RING_SLOTS;
  localparam ENTRY_W = 2 * PW + F;
  localparam LANE_DEPTH = 4;
  localparam LANE_DEPTH_W = 2;
  // issue register, difference, product, sum, rounding
  localparam TERM_STAGES = 5;
  localparam SIDE_W = 1 + RSY_BIN_W + 1 + 1;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [1:0] ST_TAIL = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [JS-1:0] sched_slot_valid;
  input wire [JS*RSY_NBINS_W-1:0] sched_slot_nbins;
  input wire [JS-1:0] sched_slot_kill;
  input wire [H*RS-1:0] pref_ring_alloc;
  input wire [H*RS-1:0] pref_ring_landed;
  input wire [H*RS-1:0] pref_ring_first;
  input wire [H*RSY_SLOT_W-1:0] pref_ring_rdptr;
  output wire [H-1:0] lkp_ring_release;
  output wire [H-1:0] lkp_rd_valid;
  output wire [H*RSY_RING_WORD_W-1:0] lkp_rd_word;
  input wire [H-1:0] pref_rd_grant;
  input wire [H-1:0] pref_rd_dvalid;
  input wire [H*RSY_RAM_DW-1:0] pref_rd_data;
  input wire [1:0] cand_credit_return;
  output wire lkp_term_valid;
  output wire lkp_term_slot;
  output wire [RSY_BIN_W-1:0] lkp_term_bin;
  output wire lkp_term_last;
  output wire lkp_term_nodata;
  output wire [H*PW-1:0] lkp_term_data;
  output wire lkp_charge_valid;
  output wire lkp_charge_slot;
  output wire [RSY_CHARGE_W-1:0] lkp_charge_cycles;
  output wire lkp_count_busy;
  output wire lkp_count_stall_lane;
  output wire lkp_count_stall_credit;

  localparam BIN_LOW_W = 4;
  localparam BIN_HIGH_W = RSY_BIN_W - BIN_LOW_W;

  reg [1:0] state_q;
  reg slot_q;
  reg [JS-1:0] done_q;
  reg zero_job_q;
  reg [RSY_NBINS_W-1:0] nbins_q;
  reg [BIN_LOW_W-1:0] bin_low_q;
  reg [BIN_HIGH_W-1:0] bin_high_q;
  reg bin_carry_q;
  reg [RSY_CREDIT_W-1:0] credit_q;
  reg start_q;
  reg end_q;
  reg lanes_idle_q;
  reg lanes_any_q;
  reg lanes_two_q;
  reg popped_q;
  reg has_bin_s1;
  reg take_q;

  wire [H-1:0] lane_ready;
  wire [H*(LANE_DEPTH_W+1)-1:0] lane_count;
  wire [H*ENTRY_W-1:0] lane_entry;

  // job in turn
  // a finished slot stays done until the scheduler frees it, because the
  // slot reads valid until the job's completion record has gone out
  wire job_present;
  wire [RSY_NBINS_W-1:0] slot_nbins;
  wire kill;
  wire taking_job;

  assign job_present = sched_slot_valid[slot_q] && !done_q[slot_q];
  assign slot_nbins = sched_slot_nbins[slot_q*RSY_NBINS_W+:RSY_NBINS_W];
  assign kill = sched_slot_kill[slot_q];
  assign taking_job = (state_q == ST_IDLE) && job_present;

  // issue
  wire lanes_ready;
  wire has_credit;
  wire issue_bin;
  wire issue_tail;
  wire issue;
  wire final_bin;
  wire finish;
  wire credit_held;

  // a lane that held one entry is still ready only if nothing was popped,
  // so the previous pop picks one of the two registered ANDs
  assign lanes_ready = popped_q ? lanes_two_q : lanes_any_q;
  assign has_credit = (credit_q != {RSY_CREDIT_W{1'b0}});
  assign issue_bin = (state_q == ST_RUN) && !kill && lanes_ready && has_credit;
  assign issue_tail = (state_q == ST_TAIL) && has_credit;
  assign issue = issue_bin || issue_tail;
  assign finish = (issue_bin && final_bin) || issue_tail;
  assign credit_held = (state_q == ST_RUN) && !kill && lanes_ready && !has_credit;

  // verilator lint_off PINCONNECTEMPTY
  // only the last bin of the count is used here
  rsy_lookup_count #(
    .WIDTH(RSY_NBINS_W)
  ) u_bins_left (
    .clk  (clk),
    .rst_n(rst_n),
    .load (take_q),
    .value(nbins_q),
    .dec  (issue_bin),
    .zero (),
    .one  (final_bin)
  );
  // verilator lint_on PINCONNECTEMPTY

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      slot_q <= 1'b0;
      done_q <= {JS{1'b0}};
      zero_job_q <= 1'b0;
      nbins_q <= {RSY_NBINS_W{1'b0}};
      start_q <= 1'b0;
      end_q <= 1'b0;
      take_q <= 1'b0;
    end else begin
      take_q  <= taking_job;
      start_q <= 1'b0;
      end_q   <= 1'b0;
      done_q  <= done_q & sched_slot_valid;

      case (state_q)
        ST_IDLE: begin
          if (job_present) begin
            nbins_q <= slot_nbins;
            zero_job_q <= (slot_nbins == {RSY_NBINS_W{1'b0}});
            state_q <= (slot_nbins == {RSY_NBINS_W{1'b0}}) ? ST_TAIL : ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (lanes_idle_q) begin
            start_q <= 1'b1;
            state_q <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (!issue_bin && kill) begin
            state_q <= ST_TAIL;
          end
        end
        default: begin
        end
      endcase

      if (finish) begin
        state_q <= ST_IDLE;
        slot_q <= !slot_q;
        done_q[slot_q] <= 1'b1;
        end_q <= !zero_job_q;
      end
    end
  end

  // bin number
  // the carry into the high part lands a cycle late and is added back in the
  // first item stage, which keeps the issue decision off a long carry chain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_low_q   <= {BIN_LOW_W{1'b0}};
      bin_high_q  <= {BIN_HIGH_W{1'b0}};
      bin_carry_q <= 1'b0;
    end else if (taking_job) begin
      bin_low_q   <= {BIN_LOW_W{1'b0}};
      bin_high_q  <= {BIN_HIGH_W{1'b0}};
      bin_carry_q <= 1'b0;
    end else begin
      if (issue_bin) begin
        bin_low_q <= bin_low_q + 1'b1;
      end
      bin_carry_q <= issue_bin && (&bin_low_q);
      if (bin_carry_q) begin
        bin_high_q <= bin_high_q + 1'b1;
      end
    end
  end

  // credit and charge
  // held cycles are counted a cycle late, so the charge leaves a cycle after
  // the final item
  reg held_q;
  reg finish_q;
  reg finish_slot_q;
  reg [RSY_CHARGE_W-1:0] charge_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= RSY_CFIFO_DEPTH[RSY_CREDIT_W-1:0];
      held_q <= 1'b0;
      finish_q <= 1'b0;
      finish_slot_q <= 1'b0;
      charge_q <= {RSY_CHARGE_W{1'b0}};
    end else begin
      credit_q <= credit_q - {{(RSY_CREDIT_W - 1) {1'b0}}, issue} +
          {{(RSY_CREDIT_W - 2) {1'b0}}, cand_credit_return};
      held_q <= credit_held;
      finish_q <= finish;
      if (finish) begin
        finish_slot_q <= slot_q;
      end
      if (finish_q) begin
        charge_q <= {RSY_CHARGE_W{1'b0}};
      end else if (held_q && !(&charge_q)) begin
        charge_q <= charge_q + 1'b1;
      end
    end
  end

  // lane readiness, registered
  integer lane_index;
  reg any_all;
  reg two_all;
  reg idle_all;

  always @(*) begin
    any_all  = 1'b1;
    two_all  = 1'b1;
    idle_all = 1'b1;
    for (lane_index = 0; lane_index < H; lane_index = lane_index + 1) begin
      any_all  = any_all && (lane_count[lane_index*(LANE_DEPTH_W+1)+:LANE_DEPTH_W+1] != 0);
      two_all  = two_all && (lane_count[lane_index*(LANE_DEPTH_W+1)+:LANE_DEPTH_W+1] > 1);
      idle_all = idle_all && lane_ready[lane_index];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_any_q <= 1'b0;
      lanes_two_q <= 1'b0;
      lanes_idle_q <= 1'b0;
      popped_q <= 1'b0;
    end else begin
      lanes_any_q <= any_all;
      lanes_two_q <= two_all;
      lanes_idle_q <= idle_all;
      popped_q <= issue_bin;
    end
  end

  // lanes
  genvar lane;
  generate
    for (lane = 0; lane < H; lane = lane + 1) begin : g_lane
      rsy_lookup_lane #(
        .HARMONIC(lane + 1),
        .DEPTH   (LANE_DEPTH),
        .DEPTH_W (LANE_DEPTH_W)
      ) u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .job_start   (start_q),
        .job_nbins   (nbins_q),
        .job_end     (end_q),
        .entry_pop   (issue_bin),
        .ring_alloc  (pref_ring_alloc[lane*RS+:RS]),
        .ring_landed (pref_ring_landed[lane*RS+:RS]),
        .ring_first  (pref_ring_first[lane*RS+:RS]),
        .ring_rdptr  (pref_ring_rdptr[lane*RSY_SLOT_W+:RSY_SLOT_W]),
        .ring_release(lkp_ring_release[lane]),
        .rd_valid    (lkp_rd_valid[lane]),
        .rd_word     (lkp_rd_word[lane*RSY_RING_WORD_W+:RSY_RING_WORD_W]),
        .rd_grant    (pref_rd_grant[lane]),
        .rd_dvalid   (pref_rd_dvalid[lane]),
        .rd_data     (pref_rd_data[lane*RSY_RAM_DW+:RSY_RAM_DW]),
        .entry_data  (lane_entry[lane*ENTRY_W+:ENTRY_W]),
        .entry_count (lane_count[lane*(LANE_DEPTH_W+1)+:LANE_DEPTH_W+1]),
        .lane_ready  (lane_ready[lane])
      );

      rsy_lookup_interp u_interp (
        .clk       (clk),
        .has_bin_s1(has_bin_s1),
        .power_low (lane_entry[lane*ENTRY_W+F+:PW]),
        .power_high(lane_entry[lane*ENTRY_W+F+PW+:PW]),
        .frac      (lane_entry[lane*ENTRY_W+:F]),
        .term      (lkp_term_data[lane*PW+:PW])
      );
    end
  endgenerate

  // item fields follow the interpolation stages
  localparam SIDE_S1_W = 1 + BIN_HIGH_W + 1 + BIN_LOW_W + 1 + 1;

  reg [TERM_STAGES-1:0] valid_q;
  reg [SIDE_S1_W-1:0] side_s1;
  reg [(TERM_STAGES-1)*SIDE_W-1:0] side_q;
  wire item_slot_s1;
  wire [BIN_HIGH_W-1:0] item_high_s1;
  wire item_carry_s1;
  wire [BIN_LOW_W-1:0] item_low_s1;
  wire item_last_s1;
  wire item_nodata_s1;
  wire [SIDE_W-1:0] side_s2_in;

  assign {item_slot_s1, item_high_s1, item_carry_s1, item_low_s1, item_last_s1, item_nodata_s1} =
      side_s1;
  assign side_s2_in = {
    item_slot_s1,
    item_high_s1 + {{(BIN_HIGH_W - 1) {1'b0}}, item_carry_s1},
    item_low_s1,
    item_last_s1,
    item_nodata_s1
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {TERM_STAGES{1'b0}};
      has_bin_s1 <= 1'b0;
    end else begin
      valid_q <= {valid_q[TERM_STAGES-2:0], issue};
      has_bin_s1 <= issue_bin;
    end
  end

  always @(posedge clk) begin
    side_s1 <= {slot_q, bin_high_q, bin_carry_q, bin_low_q, finish, issue_tail};
    side_q  <= {side_q[(TERM_STAGES-2)*SIDE_W-1:0], side_s2_in};
  end

  assign lkp_term_valid = valid_q[TERM_STAGES-1];
  assign {lkp_term_slot, lkp_term_bin, lkp_term_last, lkp_term_nodata} =
      side_q[(TERM_STAGES-1)*SIDE_W-1-:SIDE_W];

  // charge and event pulses
  reg charge_valid_q;
  reg charge_slot_q;
  reg [RSY_CHARGE_W-1:0] charge_cycles_q;
  reg busy_q;
  reg stall_lane_q;
  reg stall_credit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_valid_q <= 1'b0;
      charge_slot_q <= 1'b0;
      charge_cycles_q <= {RSY_CHARGE_W{1'b0}};
      busy_q <= 1'b0;
      stall_lane_q <= 1'b0;
      stall_credit_q <= 1'b0;
    end else begin
      charge_valid_q <= finish_q;
      if (finish_q) begin
        charge_slot_q   <= finish_slot_q;
        charge_cycles_q <= charge_q;
      end
      busy_q <= |sched_slot_valid;
      stall_lane_q <= ((state_q == ST_RUN) || (state_q == ST_WAIT)) && !kill && has_credit &&
          !((state_q == ST_RUN) && lanes_ready);
      stall_credit_q <= credit_held || ((state_q == ST_TAIL) && !has_credit);
    end
  end

  assign lkp_charge_valid = charge_valid_q;
  assign lkp_charge_slot = charge_slot_q;
  assign lkp_charge_cycles = charge_cycles_q;
  assign lkp_count_busy = busy_q;
  assign lkp_count_stall_lane = stall_lane_q;
  assign lkp_count_stall_credit = stall_credit_q;

endmodule

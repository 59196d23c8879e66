module rsy_cand_filter (
  clk,
  rst_n,
  peak_valid,
  peak_slot,
  peak_bin,
  peak_last,
  peak_nodata,
  peak_hit,
  peak_sum,
  sched_disp_valid,
  sched_disp_slot,
  sched_disp_quota,
  sched_slot_queue,
  sched_slot_kill,
  regs_q_quota_interval,
  regs_interval,
  regs_interval_restart,
  filt_push_valid,
  filt_push_data,
  filt_credit,
  filt_count_valid,
  filt_count_queue,
  filt_count_bin,
  filt_count_accept,
  filt_count_drop_spectrum,
  filt_count_drop_interval,
  filt_job_records,
  filt_job_drop_spectrum,
  filt_job_drop_interval,
  filt_job_bins
);
  `include "rsy_params.vh"

  localparam QN = RSY_QUEUES;
  localparam JS = RSY_JOB_SLOTS;
  localparam LV = RSY_LEVELS;
  localparam CW = 3;
  localparam ENTRY_W = 1 + RSY_BIN_W + LV + LV * RSY_SUM_W + 1;
  localparam ROOM_W = RSY_QUOTA_W + 3;
  localparam [ROOM_W-1:0] ROOM_FLOOR = {3'b111, {(ROOM_W - 3) {1'b0}}};
  localparam [CW-1:0] LEVEL_COUNT = LV;
  localparam [ROOM_W-1:0] LV_ROOM = LV;
  localparam [RSY_QUOTA_W-1:0] LV_QUOTA = LV;
  localparam signed [ROOM_W-1:0] DELTA_STEP = 1 << CW;
  localparam ROOM_SPLIT = 13;

  input wire clk;
  input wire rst_n;
  input wire peak_valid;
  input wire peak_slot;
  input wire [RSY_BIN_W-1:0] peak_bin;
  input wire peak_last;
  input wire peak_nodata;
  input wire [LV-1:0] peak_hit;
  input wire [LV*RSY_SUM_W-1:0] peak_sum;
  input wire sched_disp_valid;
  input wire sched_disp_slot;
  input wire [RSY_QUOTA_W-1:0] sched_disp_quota;
  input wire [JS*RSY_QW-1:0] sched_slot_queue;
  input wire [JS-1:0] sched_slot_kill;
  input wire [QN*RSY_QUOTA_W-1:0] regs_q_quota_interval;
  input wire [31:0] regs_interval;
  input wire regs_interval_restart;
  output reg filt_push_valid;
  output reg [ENTRY_W-1:0] filt_push_data;
  output reg filt_credit;
  output reg filt_count_valid;
  output reg [RSY_QW-1:0] filt_count_queue;
  output reg filt_count_bin;
  output reg [CW-1:0] filt_count_accept;
  output reg [CW-1:0] filt_count_drop_spectrum;
  output reg [CW-1:0] filt_count_drop_interval;
  output wire [JS*32-1:0] filt_job_records;
  output wire [JS*32-1:0] filt_job_drop_spectrum;
  output wire [JS*32-1:0] filt_job_drop_interval;
  output wire [JS*32-1:0] filt_job_bins;

  // input stage
  reg item_valid_s1;
  reg item_slot_s1;
  reg [JS-1:0] kill_q;
  reg [RSY_QW-1:0] item_queue_s1;
  reg [RSY_BIN_W-1:0] item_bin_s1;
  reg item_last_s1;
  reg item_nodata_s1;
  reg [LV-1:0] item_hit_s1;
  reg [LV*RSY_SUM_W-1:0] item_sum_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_s1 <= 1'b0;
      kill_q <= {JS{1'b0}};
      item_slot_s1 <= 1'b0;
      item_queue_s1 <= {RSY_QW{1'b0}};
      item_bin_s1 <= {RSY_BIN_W{1'b0}};
      item_last_s1 <= 1'b0;
      item_nodata_s1 <= 1'b0;
      item_hit_s1 <= {LV{1'b0}};
    end else begin
      item_valid_s1 <= peak_valid;
      // kill is registered beside the item, so it stops items that reach the filter a cycle after it rises
      kill_q <= sched_slot_kill;
      if (peak_valid) begin
        item_slot_s1 <= peak_slot;
        item_queue_s1 <= sched_slot_queue[peak_slot*RSY_QW+:RSY_QW];
        item_bin_s1 <= peak_bin;
        item_last_s1 <= peak_last;
        item_nodata_s1 <= peak_nodata;
        item_hit_s1 <= peak_hit;
      end
    end
  end

  always @(posedge clk) begin
    if (peak_valid) begin
      item_sum_s1 <= peak_sum;
    end
  end

  // job and queue quota state
  reg [RSY_QUOTA_W-1:0] spectrum_left_q[0:JS-1];
  reg [CW-1:0] spectrum_small_q[0:JS-1];
  reg count_slot_q;
  reg [31:0] job_records_q[0:JS-1];
  reg [31:0] job_drop_spectrum_q[0:JS-1];
  reg [31:0] job_drop_interval_q[0:JS-1];
  reg [31:0] job_bins_q[0:JS-1];
  reg signed [ROOM_W-1:0] interval_room_q[0:QN-1];
  reg [CW-1:0] room_small_q[0:QN-1];
  reg [RSY_QUOTA_W-1:0] quota_seen_q[0:QN-1];
  reg [31:0] interval_count_q;
  reg interval_end_q;
  reg interval_limit_q;
  reg [QN-1:0] quota_open_q;

  wire item_kill;
  wire [LV-1:0] hits;
  wire [CW-1:0] spectrum_small;
  wire [CW-1:0] room_small;
  wire [CW-1:0] allowed;
  wire spectrum_first;
  wire interval_boundary;
  wire interval_reload;
  reg [LV-1:0] keep;
  reg [CW-1:0] hit_count;
  reg [CW-1:0] accept_count;
  wire [CW-1:0] drop_count;
  wire write_entry;

  assign item_kill = kill_q[item_slot_s1];
  assign hits = item_hit_s1 & {LV{item_valid_s1 && !item_nodata_s1 && !item_kill}};
  // quota room clipped to the level count, kept beside the full counts
  assign spectrum_small = spectrum_small_q[item_slot_s1];
  assign room_small = (!interval_limit_q || quota_open_q[item_queue_s1]) ? LEVEL_COUNT
                                                                         : room_small_q[item_queue_s1];
  assign allowed = (spectrum_small <= room_small) ? spectrum_small : room_small;

  // a rejected hit is a spectrum drop when the job quota is the tighter limit
  assign spectrum_first = (spectrum_small <= room_small);

  integer level;
  always @(*) begin
    keep = {LV{1'b0}};
    hit_count = {CW{1'b0}};
    for (level = 0; level < LV; level = level + 1) begin
      if (hits[level]) begin
        hit_count   = hit_count + 1'b1;
        keep[level] = (hit_count <= allowed);
      end
    end
  end

  always @(*) begin
    accept_count = {CW{1'b0}};
    for (level = 0; level < LV; level = level + 1) begin
      accept_count = accept_count + {{(CW - 1) {1'b0}}, keep[level]};
    end
  end

  assign drop_count = hit_count - accept_count;
  assign write_entry = item_valid_s1 && ((keep != {LV{1'b0}}) || item_last_s1);

  // interval clock
  // The interval counts up from zero, and interval_end_q marks its last cycle. A
  // count that clears on reload shares no carry chain with the reload value, so the
  // late reload select acts only at the end of the increment.
  assign interval_boundary = interval_limit_q && interval_end_q;
  assign interval_reload = regs_interval_restart || interval_boundary || !interval_limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_count_q <= 32'd0;
      interval_end_q   <= 1'b1;
      interval_limit_q <= 1'b0;
    end else begin
      interval_limit_q <= (regs_interval != 32'd0);
      if (interval_reload) begin
        interval_count_q <= 32'd0;
        interval_end_q   <= (regs_interval == 32'd1);
      end else begin
        interval_count_q <= interval_count_q + 1'b1;
        interval_end_q   <= (interval_count_q == regs_interval - 32'd2);
      end
    end
  end

  // carry select at ROOM_SPLIT, so that the room compares start early
  function [ROOM_W-1:0] room_add;
    input [ROOM_W-1:0] left;
    input [ROOM_W-1:0] right;
    reg [ROOM_SPLIT:0] low;
    reg [ROOM_W-1:ROOM_SPLIT] high;
    reg [ROOM_W-1:ROOM_SPLIT] high_carry;
    begin
      low = {1'b0, left[ROOM_SPLIT-1:0]} + {1'b0, right[ROOM_SPLIT-1:0]};
      high = left[ROOM_W-1:ROOM_SPLIT] + right[ROOM_W-1:ROOM_SPLIT];
      high_carry = left[ROOM_W-1:ROOM_SPLIT] + right[ROOM_W-1:ROOM_SPLIT] + 1'b1;
      room_add = {low[ROOM_SPLIT] ? high_carry : high, low[ROOM_SPLIT-1:0]};
    end
  endfunction

  // per-queue interval room
  genvar queue;
  generate
    for (queue = 0; queue < QN; queue = queue + 1) begin : g_room
      wire [RSY_QUOTA_W-1:0] quota_now;
      reg signed [ROOM_W-1:0] quota_delta_q;
      reg signed [ROOM_W-1:0] quota_delta_less_q;
      wire signed [ROOM_W-1:0] quota_delta;
      wire [CW-1:0] used_now;
      reg [CW-1:0] used_q;
      wire [CW:0] room_low;
      // the low bits of room_base_less equal those of room_base
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [ROOM_W-1:0] room_base_less;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [ROOM_W-1:0] room_next;
      wire signed [ROOM_W-1:0] room_base;
      wire room_negative;
      wire room_large;
      wire [CW:0] room_short;
      reg [CW-1:0] short_after[0:(1<<CW)-1];
      wire [CW-1:0] small_after;
      integer used;

      assign quota_now = regs_q_quota_interval[queue*RSY_QUOTA_W+:RSY_QUOTA_W];
      // The use of an item is known late, so interval_room_q takes it a cycle later, from
      // used_q. Only the low bits subtract it, and the upper bits take room_base or
      // room_base - 8, both formed from the flops, on the borrow.
      assign used_now = (item_queue_s1 == queue) ? accept_count : {CW{1'b0}};
      assign room_base = room_add(interval_room_q[queue], quota_delta_q);
      assign room_base_less = room_add(interval_room_q[queue], quota_delta_less_q);
      assign room_low = {1'b0, room_base[CW-1:0]} - {1'b0, used_q};
      assign room_next = {
        room_low[CW] ? room_base_less[ROOM_W-1:CW] : room_base[ROOM_W-1:CW], room_low[CW-1:0]
      };
      assign quota_delta = $signed({3'b000, quota_now}) - $signed({3'b000, quota_seen_q[queue]});

      // The clipped room is taken from room_next, so the pending use is seen. The late use
      // selects only among the clipped values of the low bits, and the sign and the upper
      // bits, which come from the long carry chain, are applied after that select.
      assign room_negative = room_low[CW] ? room_base_less[ROOM_W-1] : room_base[ROOM_W-1];
      assign room_large = room_low[CW] ? (room_base_less[ROOM_W-2:CW+1] != {(ROOM_W - CW - 2) {1'b0}})
                                       : (room_base[ROOM_W-2:CW+1] != {(ROOM_W - CW - 2) {1'b0}});
      assign room_short = room_next[CW:0];

      always @(*) begin
        for (used = 0; used < (1 << CW); used = used + 1) begin
          if (room_short < used[CW:0]) begin
            short_after[used] = {CW{1'b0}};
          end else if (room_short >= used[CW:0] + LV_ROOM[CW:0]) begin
            short_after[used] = LEVEL_COUNT;
          end else begin
            short_after[used] = room_short[CW-1:0] - used[CW-1:0];
          end
        end
      end

      assign small_after = room_negative ? {CW{1'b0}}
                         : room_large ? LEVEL_COUNT : short_after[used_now];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          interval_room_q[queue] <= {ROOM_W{1'b0}};
          used_q <= {CW{1'b0}};
          room_small_q[queue] <= {CW{1'b0}};
          quota_delta_q <= {ROOM_W{1'b0}};
          quota_delta_less_q <= -DELTA_STEP;
          quota_seen_q[queue] <= {RSY_QUOTA_W{1'b0}};
          quota_open_q[queue] <= 1'b1;
        end else begin
          quota_seen_q[queue] <= quota_now;

          // a QUOTA_INTERVAL write moves the room by the difference a cycle later, unless the interval restarts
          if (regs_interval_restart || interval_boundary) begin
            quota_delta_q <= {ROOM_W{1'b0}};
            quota_delta_less_q <= -DELTA_STEP;
          end else begin
            quota_delta_q <= quota_delta;
            quota_delta_less_q <= quota_delta - DELTA_STEP;
          end
          quota_open_q[queue] <= (quota_now == {RSY_QUOTA_W{1'b0}});
          if (regs_interval_restart || interval_boundary) begin
            room_small_q[queue] <= (quota_now >= LV) ? LEVEL_COUNT : quota_now[CW-1:0];
          end else begin
            room_small_q[queue] <= small_after;
          end
          if (regs_interval_restart || interval_boundary) begin
            interval_room_q[queue] <= {3'b000, quota_now};
            used_q <= {CW{1'b0}};
          end else if (interval_room_q[queue][ROOM_W-1:ROOM_W-2] == 2'b10) begin
            // A room far below zero is pulled back to the floor from the flop, off the adder
            // path. The flop lies above the room by at most used_q, which can delay the pull a cycle.
            interval_room_q[queue] <= ROOM_FLOOR;
            used_q <= {CW{1'b0}};
          end else begin
            interval_room_q[queue] <= room_next;
            used_q <= used_now;
          end
        end
      end
    end
  endgenerate

  // per-job quota and statistics
  genvar slot;
  generate
    for (slot = 0; slot < JS; slot = slot + 1) begin : g_job
      wire dispatch_here;
      wire item_here;
      wire count_here;
      reg [CW-1:0] left_after[0:(1<<CW)-1];
      reg [CW-1:0] spectrum_used_q;
      wire [RSY_QUOTA_W-1:0] spectrum_now;
      integer used;

      // The use of an item is taken from spectrum_left_q a cycle later, from a flop,
      // so that the late accept count only selects among the clipped values below.
      assign spectrum_now = spectrum_left_q[slot] - {{(RSY_QUOTA_W - CW) {1'b0}}, spectrum_used_q};

      always @(*) begin
        for (used = 0; used < (1 << CW); used = used + 1) begin
          if (spectrum_now >= used[RSY_QUOTA_W-1:0] + LV_QUOTA) begin
            left_after[used] = LEVEL_COUNT;
          end else begin
            left_after[used] = spectrum_now[CW-1:0] - used[CW-1:0];
          end
        end
      end

      assign dispatch_here = sched_disp_valid && (sched_disp_slot == slot);
      assign item_here = item_valid_s1 && (item_slot_s1 == slot);
      assign count_here = filt_count_valid && (count_slot_q == slot);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          spectrum_left_q[slot] <= {RSY_QUOTA_W{1'b0}};
          spectrum_used_q <= {CW{1'b0}};
          spectrum_small_q[slot] <= {CW{1'b0}};
          job_records_q[slot] <= 32'd0;
          job_drop_spectrum_q[slot] <= 32'd0;
          job_drop_interval_q[slot] <= 32'd0;
          job_bins_q[slot] <= 32'd0;
        end else if (dispatch_here) begin
          spectrum_left_q[slot] <= sched_disp_quota;
          spectrum_used_q <= {CW{1'b0}};
          spectrum_small_q[slot] <= (sched_disp_quota >= LV) ? LEVEL_COUNT : sched_disp_quota[CW-1:0];
          job_records_q[slot] <= 32'd0;
          job_drop_spectrum_q[slot] <= 32'd0;
          job_drop_interval_q[slot] <= 32'd0;
          job_bins_q[slot] <= 32'd0;
        end else begin
          spectrum_left_q[slot] <= spectrum_now;
          spectrum_used_q <= item_here ? accept_count : {CW{1'b0}};
          if (item_here) begin
            spectrum_small_q[slot] <= left_after[accept_count];
          end

          // job statistics follow one cycle behind, from the registered counts
          if (count_here) begin
            job_records_q[slot] <= job_records_q[slot] + {{(32 - CW) {1'b0}}, filt_count_accept};
            job_drop_spectrum_q[slot] <= job_drop_spectrum_q[slot]
                                       + {{(32 - CW) {1'b0}}, filt_count_drop_spectrum};
            job_drop_interval_q[slot] <= job_drop_interval_q[slot]
                                       + {{(32 - CW) {1'b0}}, filt_count_drop_interval};
            job_bins_q[slot] <= job_bins_q[slot] + {31'd0, filt_count_bin};
          end
        end
      end

      assign filt_job_records[slot*32+:32] = job_records_q[slot];
      assign filt_job_drop_spectrum[slot*32+:32] = job_drop_spectrum_q[slot];
      assign filt_job_drop_interval[slot*32+:32] = job_drop_interval_q[slot];
      assign filt_job_bins[slot*32+:32] = job_bins_q[slot];
    end
  endgenerate

  // fifo entry, credit and counter events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filt_push_valid <= 1'b0;
      filt_credit <= 1'b0;
      filt_count_valid <= 1'b0;
      count_slot_q <= 1'b0;
      filt_count_queue <= {RSY_QW{1'b0}};
      filt_count_bin <= 1'b0;
      filt_count_accept <= {CW{1'b0}};
      filt_count_drop_spectrum <= {CW{1'b0}};
      filt_count_drop_interval <= {CW{1'b0}};
    end else begin
      filt_push_valid <= write_entry;
      filt_credit <= item_valid_s1 && !write_entry;
      filt_count_valid <= item_valid_s1;
      count_slot_q <= item_slot_s1;
      filt_count_queue <= item_queue_s1;
      filt_count_bin <= item_valid_s1 && !item_nodata_s1;
      filt_count_accept <= accept_count;
      filt_count_drop_spectrum <= spectrum_first ? drop_count : {CW{1'b0}};
      filt_count_drop_interval <= spectrum_first ? {CW{1'b0}} : drop_count;
    end
  end

  always @(posedge clk) begin
    if (write_entry) begin
      filt_push_data <= {item_last_s1, item_sum_s1, keep, item_bin_s1, item_slot_s1};
    end
  end

endmodule

module rsy_peak_chk (
  clk,
  rst_n,
  hsum_valid,
  hsum_slot,
  hsum_bin,
  hsum_last,
  hsum_nodata,
  hsum_sum,
  sched_slot_thresh,
  peak_valid,
  peak_slot,
  peak_bin,
  peak_last,
  peak_nodata,
  peak_hit,
  peak_sum
);
  `include "rsy_params.vh"

  localparam SW = RSY_SUM_W;
  localparam ITEM_W = 1 + RSY_BIN_W + 1 + 1 + SW;
  // an item waits at most for three newer items or three empties
  localparam MAX_HELD = 8;

  input wire clk;
  input wire rst_n;
  input wire hsum_valid;
  input wire hsum_slot;
  input wire [RSY_BIN_W-1:0] hsum_bin;
  input wire hsum_last;
  input wire hsum_nodata;
  input wire [SW-1:0] hsum_sum;
  input wire [RSY_JOB_SLOTS*RSY_THR_W-1:0] sched_slot_thresh;
  input wire peak_valid;
  input wire peak_slot;
  input wire [RSY_BIN_W-1:0] peak_bin;
  input wire peak_last;
  input wire peak_nodata;
  input wire peak_hit;
  input wire [SW-1:0] peak_sum;

  // items leave in the order they came, unchanged
  logic [ITEM_W-1:0] pending[$];
  logic [ITEM_W-1:0] head;
  logic order_ok;
  logic had_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      order_ok <= 1'b1;
      had_pending <= 1'b1;
    end else begin
      order_ok <= 1'b1;
      had_pending <= 1'b1;
      if (peak_valid) begin
        if (pending.size() == 0) begin
          had_pending <= 1'b0;
        end else begin
          head = pending.pop_front();
          order_ok <= (head == {peak_slot, peak_bin, peak_last, peak_nodata, peak_sum}) ||
              (peak_nodata && head[ITEM_W-1-:RSY_BIN_W+3] ==
               {peak_slot, peak_bin, peak_last, peak_nodata});
        end
      end
      if (hsum_valid) pending.push_back({hsum_slot, hsum_bin, hsum_last, hsum_nodata, hsum_sum});
    end
  end

  a_output_expected :
  assert property (@(posedge clk) disable iff (!rst_n) had_pending);

  a_output_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  a_window_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) pending.size() <= MAX_HELD);

  a_hit_real_bin :
  assert property (@(posedge clk) disable iff (!rst_n) peak_valid && peak_hit |-> !peak_nodata);

  a_hit_over_threshold :
  assert property (@(posedge clk) disable iff (!rst_n)
    peak_valid && peak_hit |->
        {{(RSY_THR_W - SW) {1'b0}}, peak_sum} > sched_slot_thresh[peak_slot*RSY_THR_W+:RSY_THR_W]);

endmodule

bind rsy_peak rsy_peak_chk u_peak_chk (.*);

module rsy_peak_lockstep_chk (
  clk,
  rst_n,
  peak_valid,
  peak_slot,
  peak_bin,
  peak_last,
  peak_nodata
);
  `include "rsy_params.vh"

  localparam LV = RSY_LEVELS;

  input wire clk;
  input wire rst_n;
  input wire [LV-1:0] peak_valid;
  input wire [LV-1:0] peak_slot;
  input wire [LV*RSY_BIN_W-1:0] peak_bin;
  input wire [LV-1:0] peak_last;
  input wire [LV-1:0] peak_nodata;

  function automatic bit same_item(input logic [LV-1:0] valid, input logic [LV-1:0] slot,
                                   input logic [LV*RSY_BIN_W-1:0] bin, input logic [LV-1:0] last,
                                   input logic [LV-1:0] nodata);
    for (int level = 1; level < LV; level++) begin
      if (valid[level] != valid[0]) return 1'b0;
      if (valid[0] && (slot[level] != slot[0] || last[level] != last[0] ||
                       nodata[level] != nodata[0] ||
                       bin[level*RSY_BIN_W+:RSY_BIN_W] != bin[RSY_BIN_W-1:0]))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  a_levels_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) same_item(
    peak_valid, peak_slot, peak_bin, peak_last, peak_nodata
  ));

endmodule

// the top level is absent from the unit testbenches, where this bind is idle
bind rsy_top rsy_peak_lockstep_chk u_peak_lockstep_chk (
  .clk        (clk),
  .rst_n      (rst_sync_n),
  .peak_valid (peak_valid),
  .peak_slot  (peak_slot),
  .peak_bin   (peak_bin),
  .peak_last  (peak_last),
  .peak_nodata(peak_nodata)
);

module rsy_peak (
  clk,
  rst_n,
  hsum_valid,
  hsum_slot,
  hsum_bin,
  hsum_last,
  hsum_nodata,
  hsum_sum,
  sched_slot_thresh,
  sched_slot_window,
  peak_valid,
  peak_slot,
  peak_bin,
  peak_last,
  peak_nodata,
  peak_hit,
  peak_sum
);
  `include "rsy_params.vh"

  localparam JS = RSY_JOB_SLOTS;
  localparam SW = RSY_SUM_W;
  localparam DEPTH = RSY_WIN_MAX;
  // an item is decided at this entry, so the widest window (k-4 .. k+3) is
  // held with three newer and four older neighbours
  localparam CENTER = 3;

  input wire clk;
  input wire rst_n;
  input wire hsum_valid;
  input wire hsum_slot;
  input wire [RSY_BIN_W-1:0] hsum_bin;
  input wire hsum_last;
  input wire hsum_nodata;
  input wire [SW-1:0] hsum_sum;
  input wire [JS*RSY_THR_W-1:0] sched_slot_thresh;
  input wire [JS*RSY_WIN_W-1:0] sched_slot_window;
  output wire peak_valid;
  output wire peak_slot;
  output wire [RSY_BIN_W-1:0] peak_bin;
  output wire peak_last;
  output wire peak_nodata;
  output wire peak_hit;
  output wire [SW-1:0] peak_sum;

  integer entry;

  // window, entry 0 newest
  reg [DEPTH-1:0] item_q;
  reg [DEPTH-1:0] last_q;
  reg [DEPTH-1:0] nodata_q;
  reg [DEPTH-1:0] slot_q;
  reg [RSY_BIN_W-1:0] bin_q[0:DEPTH-1];
  reg [SW-1:0] sum_q[0:DEPTH-1];
  reg shifted_q;
  wire shift;

  // empties enter only behind a job's last item
  assign shift = hsum_valid || !item_q[0] || last_q[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_q <= {DEPTH{1'b0}};
      last_q <= {DEPTH{1'b0}};
      nodata_q <= {DEPTH{1'b0}};
      shifted_q <= 1'b0;
    end else begin
      shifted_q <= shift;
      if (shift) begin
        item_q   <= {item_q[DEPTH-2:0], hsum_valid};
        last_q   <= {last_q[DEPTH-2:0], hsum_valid && hsum_last};
        nodata_q <= {nodata_q[DEPTH-2:0], hsum_valid && hsum_nodata};
      end
    end
  end

  always @(posedge clk) begin
    if (shift) begin
      slot_q   <= {slot_q[DEPTH-2:0], hsum_slot};
      bin_q[0] <= hsum_bin;
      sum_q[0] <= hsum_sum;
      for (entry = 1; entry < DEPTH; entry = entry + 1) begin
        bin_q[entry] <= bin_q[entry-1];
        sum_q[entry] <= sum_q[entry-1];
      end
    end
  end

  // job configuration of the centre item
  wire center_slot;
  wire [RSY_WIN_W-1:0] window;
  wire [RSY_THR_W-1:0] thresh;
  reg [2:0] reach_older;
  reg [2:0] reach_newer;

  assign center_slot = slot_q[CENTER];
  assign window = sched_slot_window[center_slot*RSY_WIN_W+:RSY_WIN_W];
  assign thresh = sched_slot_thresh[center_slot*RSY_THR_W+:RSY_THR_W];

  // W spans floor(W/2) older and W-1-floor(W/2) newer bins. Values outside
  // 1 .. 8 come only with zero-bin jobs and are clamped.
  always @(*) begin
    case (window)
      4'd0, 4'd1: begin
        reach_older = 3'd0;
        reach_newer = 3'd0;
      end
      4'd2: begin
        reach_older = 3'd1;
        reach_newer = 3'd0;
      end
      4'd3: begin
        reach_older = 3'd1;
        reach_newer = 3'd1;
      end
      4'd4: begin
        reach_older = 3'd2;
        reach_newer = 3'd1;
      end
      4'd5: begin
        reach_older = 3'd2;
        reach_newer = 3'd2;
      end
      4'd6: begin
        reach_older = 3'd3;
        reach_newer = 3'd2;
      end
      4'd7: begin
        reach_older = 3'd3;
        reach_newer = 3'd3;
      end
      default: begin
        reach_older = 3'd4;
        reach_newer = 3'd3;
      end
    endcase
  end

  // neighbour tests
  // a neighbour belongs to the centre's job when no job end lies between
  // them, which also keeps job n and job n+2 apart although they share a slot
  reg [DEPTH-1:0] same_job;
  reg [DEPTH-1:0] in_window;
  reg [DEPTH-1:0] beaten;
  reg [DEPTH-1:0] neighbour_ok;

  always @(*) begin
    same_job = {DEPTH{1'b0}};
    in_window = {DEPTH{1'b0}};
    beaten = {DEPTH{1'b0}};

    same_job[CENTER-1] = !last_q[CENTER];
    for (entry = CENTER - 2; entry >= 0; entry = entry - 1) begin
      same_job[entry] = same_job[entry+1] && !last_q[entry+1];
    end
    same_job[CENTER+1] = !last_q[CENTER+1];
    for (entry = CENTER + 2; entry < DEPTH; entry = entry + 1) begin
      same_job[entry] = same_job[entry-1] && !last_q[entry];
    end

    for (entry = 0; entry < CENTER; entry = entry + 1) begin
      in_window[entry] = (CENTER - entry) <= reach_newer;
      beaten[entry] = sum_q[CENTER] >= sum_q[entry];
    end
    for (entry = CENTER + 1; entry < DEPTH; entry = entry + 1) begin
      in_window[entry] = (entry - CENTER) <= reach_older;
      beaten[entry] = sum_q[CENTER] > sum_q[entry];
    end

    neighbour_ok = ~(item_q & ~nodata_q & same_job & in_window) | beaten;
    neighbour_ok[CENTER] = 1'b1;
  end

  // decision stages
  reg valid_s1;
  reg slot_s1;
  reg [RSY_BIN_W-1:0] bin_s1;
  reg last_s1;
  reg nodata_s1;
  reg [SW-1:0] sum_s1;
  reg above_s1;
  reg [DEPTH-1:0] neighbour_ok_s1;
  reg valid_s2;
  reg slot_s2;
  reg [RSY_BIN_W-1:0] bin_s2;
  reg last_s2;
  reg nodata_s2;
  reg hit_s2;
  reg [SW-1:0] sum_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= shifted_q && item_q[CENTER];
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    slot_s1 <= center_slot;
    bin_s1 <= bin_q[CENTER];
    last_s1 <= last_q[CENTER];
    nodata_s1 <= nodata_q[CENTER];
    sum_s1 <= sum_q[CENTER];
    above_s1 <= {{(RSY_THR_W - SW) {1'b0}}, sum_q[CENTER]} > thresh;
    neighbour_ok_s1 <= neighbour_ok;

    slot_s2 <= slot_s1;
    bin_s2 <= bin_s1;
    last_s2 <= last_s1;
    nodata_s2 <= nodata_s1;
    sum_s2 <= sum_s1;
    hit_s2 <= !nodata_s1 && above_s1 && (&neighbour_ok_s1);
  end

  assign peak_valid = valid_s2;
  assign peak_slot = slot_s2;
  assign peak_bin = bin_s2;
  assign peak_last = last_s2;
  assign peak_nodata = nodata_s2;
  assign peak_hit = hit_s2;
  assign peak_sum = sum_s2;

endmodule

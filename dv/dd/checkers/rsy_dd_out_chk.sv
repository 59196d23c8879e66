module rsy_dd_out_chk #(
  parameter int SAT_W = 6
) (
  input logic clk,
  input logic rst_n,
  input logic axi_awvalid,
  input logic axi_awready,
  input logic [6:0] axi_awid,
  input logic [39:0] axi_awaddr,
  input logic [7:0] axi_awlen,
  input logic [2:0] axi_awsize,
  input logic [1:0] axi_awburst,
  input logic axi_wvalid,
  input logic axi_wready,
  input logic axi_wlast,
  input logic axi_bvalid,
  input logic axi_bready,
  input logic job_stop,
  input logic issue,
  input logic rec_start,
  input logic release_valid,
  input logic out_wbeat,
  input logic [SAT_W-1:0] release_sat,
  input logic [SAT_W-1:0] out_sat_inc,
  input logic out_record_offer,
  input logic out_done,
  input logic [7:0] aw_beats_seen,
  input logic all_strobes
);
  `include "rsy_dd_params.vh"

  localparam int BEAT_SHIFT = RSY_DD_LOG2_BEAT_S16 + 1;
  localparam int BB = RSY_DD_BURST_BEATS;

  logic aw_hold_q;
  logic [31:0] aw_beats_q;
  logic [31:0] w_beats_q;
  int block_beat;

  // beats announced by AW offers against beats sent on W
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_hold_q  <= 1'b0;
      aw_beats_q <= '0;
      w_beats_q  <= '0;
    end else begin
      aw_hold_q <= axi_awvalid && !axi_awready;
      if (axi_awvalid && !aw_hold_q) begin
        aw_beats_q <= aw_beats_q + 32'(aw_beats_seen);
      end
      if (axi_wvalid && axi_wready) begin
        w_beats_q <= w_beats_q + 1;
      end
    end
  end

  assign block_beat = int'(axi_awaddr[RSY_DD_BLOCK_SHIFT-1:BEAT_SHIFT]);

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid && !axi_awready |=> axi_awvalid && $stable(axi_awaddr) && $stable(axi_awlen));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_wvalid && !axi_wready |=> axi_wvalid && $stable(axi_wlast));

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> axi_awid == RSY_DD_WRITE_ID && axi_awsize == RSY_DD_AXI_SIZE &&
        axi_awburst == RSY_DD_BURST_INCR);

  a_aw_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> axi_awaddr[BEAT_SHIFT-1:0] == '0 && block_beat + int'(axi_awlen) < BB);

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid |-> w_beats_q < aw_beats_q);

  a_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid |-> all_strobes);

  a_no_aw_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) job_stop |-> !issue);

  a_aw_not_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid && !aw_hold_q && !out_record_offer |-> !job_stop);

  a_record_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(rec_start && issue));

  a_record_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_record_offer |-> axi_awvalid && !aw_hold_q);

  a_wbeat :
  assert property (@(posedge clk) disable iff (!rst_n) out_wbeat == $past(release_valid));

  // saturations travel with their W beat, at most one per sample
  a_sat_inc :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_sat_inc == ($past(release_valid) ? $past(release_sat) : '0));

  a_sat_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> int'(release_sat) <= RSY_DD_BEAT_S16);

  // the record is sampled only once the last output beat's saturations are in the count
  a_sat_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_record_offer |-> !out_wbeat && !release_valid);

  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> axi_bready);

  a_done_after_b :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_done |-> $past(axi_bvalid && axi_bready));
endmodule

module rsy_dd_out_asm_chk #(
  parameter int R = 16,
  parameter int PAIR_W = 4,
  parameter int HOLDS = 1
) (
  input logic clk,
  input logic rst_n,
  input logic job_start,
  input logic job_stop,
  input logic cfg_run,
  input logic round_room,
  input logic out_tree_ready,
  input logic complete,
  input logic [PAIR_W-1:0] fill_count_q,
  input logic [R-1:0] hold_valid,
  input logic [R-1:0] hold_take
);
  int held_q[R];
  logic [R-1:0] full;
  logic [R-1:0] held;

  // finished beats per row, counted here apart from the design
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int row = 0; row < R; row++) held_q[row] <= 0;
    end else begin
      for (int row = 0; row < R; row++) begin
        if (job_start || job_stop) held_q[row] <= 0;
        else held_q[row] <= held_q[row] + int'(complete) - int'(hold_take[row]);
      end
    end
  end

  always_comb begin
    for (int row = 0; row < R; row++) begin
      full[row] = (held_q[row] == HOLDS);
      held[row] = (held_q[row] != 0);
    end
  end

  a_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n) complete |-> full == '0);

  a_hold_count :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid == held);

  a_take_held :
  assert property (@(posedge clk) disable iff (!rst_n) (hold_take & ~hold_valid) == '0);

  // two-beat rows keep their beats in fixed slots, one held beat between the pointers
  if (HOLDS == 2) begin : g_slots
    for (genvar row = 0; row < R; row++) begin : g_row
      a_slot_pointers :
      assert property (@(posedge clk) disable iff (!rst_n)
        (rsy_dd_out_asm.g_row[row].g_double.write_slot_q ^
         rsy_dd_out_asm.g_row[row].g_double.read_slot_q) == (held_q[row] == 1));
    end
  end

  // the network waits only for a beat that has nowhere to go
  a_stall_needed :
  assert property (@(posedge clk) disable iff (!rst_n)
    !out_tree_ready && $past(cfg_run) && !$past(job_start) && !$past(job_stop) && $past(rst_n)
    |-> fill_count_q == '1 && (full != '0 || !$past(round_room)));
endmodule

module rsy_dd_out_bank_chk #(
  parameter int SLOTS  = 64,
  parameter int SLOT_W = 6
) (
  input logic clk,
  input logic rst_n,
  input logic write,
  input logic read,
  input logic [SLOT_W-1:0] addr,
  input logic [SLOTS-1:0] busy_q,
  input logic release_valid,
  input logic [SLOT_W-1:0] release_slot
);
  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> !busy_q[addr]);

  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(write && read));

  a_read_busy :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> busy_q[addr]);

  a_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> busy_q[release_slot]);
endmodule

module rsy_dd_out_w_chk (
  input logic clk,
  input logic rst_n,
  input logic wcmd_valid,
  input logic cmd_in_ready,
  input logic beat_push,
  input logic beat_in_ready,
  input logic rec_push,
  input logic inflight_q,
  input logic cmd_valid,
  input logic axi_wvalid
);
  a_cmd_room :
  assert property (@(posedge clk) disable iff (!rst_n) wcmd_valid |-> cmd_in_ready);

  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_in_ready);

  a_record_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(rec_push && inflight_q));

  // a burst whose AW is out reaches W two cycles later at the latest
  a_w_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(cmd_valid, 2) && $past(rst_n, 2) |-> axi_wvalid);
endmodule

module rsy_dd_out_rec_chk #(
  parameter int CW = 7,
  parameter int LIMIT = 64
) (
  input logic clk,
  input logic rst_n,
  input logic [CW-1:0] outstanding_q,
  input logic record_busy_q,
  input logic b_fire,
  input logic rec_start,
  input logic fetch_rows_idle
);
  a_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(outstanding_q) <= LIMIT);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_fire |-> outstanding_q != '0 || record_busy_q);

  a_record_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_start |-> outstanding_q == '0 && !record_busy_q && fetch_rows_idle);
endmodule

module rsy_dd_out_sched_chk #(
  parameter int R = 16,
  parameter int ROW_W = 4
) (
  input logic clk,
  input logic rst_n,
  input logic round_push,
  input logic round_in_ready,
  input logic rec_start,
  input logic free,
  input logic go,
  input logic commit,
  input logic drop,
  input logic job_stop,
  input logic job_start,
  input logic setup_valid,
  input logic [ROW_W-1:0] setup_row,
  input logic cfg_run
);
  int setup_rows_q;

  // set-up rows seen since the running job's start, its start cycle left out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) setup_rows_q <= 0;
    else if (job_start) setup_rows_q <= 0;
    else if (setup_valid && setup_rows_q < R) setup_rows_q <= setup_rows_q + 1;
  end

  // a job walks its own rows in order, and no row of the job before it follows its start
  a_setup_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_valid && !job_start |-> setup_rows_q < R && int'(setup_row) == setup_rows_q);

  // the job runs only after its own last set-up row
  a_run_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_run |-> setup_rows_q == R);

  a_round_room :
  assert property (@(posedge clk) disable iff (!rst_n) round_push |-> round_in_ready);

  a_record_free :
  assert property (@(posedge clk) disable iff (!rst_n) rec_start |-> free && !go);

  a_commit_running :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !job_stop && !drop);
endmodule

bind rsy_dd_out rsy_dd_out_chk #(
  .SAT_W(SAT_W)
) u_out_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .axi_awvalid     (axi_awvalid),
  .axi_awready     (axi_awready),
  .axi_awid        (axi_awid),
  .axi_awaddr      (axi_awaddr),
  .axi_awlen       (axi_awlen),
  .axi_awsize      (axi_awsize),
  .axi_awburst     (axi_awburst),
  .axi_wvalid      (axi_wvalid),
  .axi_wready      (axi_wready),
  .axi_wlast       (axi_wlast),
  .axi_bvalid      (axi_bvalid),
  .axi_bready      (axi_bready),
  .job_stop        (job_stop),
  .issue           (issue),
  .rec_start       (rec_start),
  .release_valid   (release_valid),
  .out_wbeat       (out_wbeat),
  .release_sat     (release_sat),
  .out_sat_inc     (out_sat_inc),
  .out_record_offer(out_record_offer),
  .out_done        (out_done),
  .aw_beats_seen   (axi_awlen + 8'd1),
  .all_strobes     (&axi_wstrb)
);

bind rsy_dd_out_asm rsy_dd_out_asm_chk #(
  .R     (R),
  .PAIR_W(PAIR_W),
  .HOLDS (HOLDS)
) u_asm_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .job_start     (job_start),
  .job_stop      (job_stop),
  .cfg_run       (cfg_run),
  .round_room    (round_room),
  .out_tree_ready(out_tree_ready),
  .complete      (complete),
  .fill_count_q  (fill_count_q),
  .hold_valid    (hold_valid),
  .hold_take     (hold_take)
);

bind rsy_dd_out_bank rsy_dd_out_bank_chk #(
  .SLOTS (ROWS * ROW_BEATS),
  .SLOT_W(MACRO_AW)
) u_bank_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .write        (write),
  .read         (read),
  .addr         (addr),
  .busy_q       (busy_q),
  .release_valid(release_valid),
  .release_slot ({release_row, release_pos})
);

bind rsy_dd_out_w rsy_dd_out_w_chk u_w_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .wcmd_valid   (wcmd_valid),
  .cmd_in_ready (cmd_in_ready),
  .beat_push    (beat_push),
  .beat_in_ready(beat_in_ready),
  .rec_push     (rec_push),
  .inflight_q   (inflight_q),
  .cmd_valid    (cmd_valid),
  .axi_wvalid   (axi_wvalid)
);

bind rsy_dd_out_rec rsy_dd_out_rec_chk #(
  .CW   (CW),
  .LIMIT(RSY_DD_WR_OUTSTANDING)
) u_rec_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .outstanding_q  (outstanding_q),
  .record_busy_q  (record_busy_q),
  .b_fire         (b_fire),
  .rec_start      (rec_start),
  .fetch_rows_idle(fetch_rows_idle)
);

bind rsy_dd_out_sched rsy_dd_out_sched_chk #(
  .R    (R),
  .ROW_W(ROW_W)
) u_sched_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .round_push    (round_push),
  .round_in_ready(round_in_ready),
  .rec_start     (rec_start),
  .free          (free),
  .go            (go),
  .commit        (commit),
  .drop          (drop),
  .job_stop      (job_stop),
  .job_start     (job_start),
  .setup_valid   (setup_valid),
  .setup_row     (setup_row),
  .cfg_run       (cfg_run)
);

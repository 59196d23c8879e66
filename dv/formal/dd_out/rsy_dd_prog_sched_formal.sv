module rsy_dd_prog_sched_formal (
  input logic clk,
  input logic axi_awready,
  input logic job_start,
  input logic job_stop,
  input logic [39:0] job_out_base,
  input logic [31:0] job_out_pitch,
  input logic [24:0] job_tout,
  input logic [3:0] job_c,
  input logic [39:0] job_desc_addr,
  input logic [8*6-1:0] burst_count,
  input logic round_push,
  input logic [7:0] round_mask,
  input logic aw_room,
  input logic wcmd_room,
  input logic rec_start
);
  `include "rsy_dd_params.vh"

  localparam int ROW_W = RSY_DD_ROW_W;
  localparam int LEN_W = RSY_DD_BURST_W + 1;
  localparam int NB_W = RSY_DD_LEN_W - RSY_DD_LOG2_BEAT_S16;
  localparam int BW = RSY_DD_BURST_W;
  localparam int CNT_W = 6;

  // the memory takes an AW within WAIT cycles of its offer
  localparam int WAIT = 3;
  localparam int CW = 4;

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  logic rounds_empty;
  logic round_room;
  logic axi_awvalid;
  logic [6:0] axi_awid;
  logic [39:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic setup_valid;
  logic [ROW_W-1:0] setup_row;
  logic [LEN_W-1:0] setup_pos;
  logic cfg_run;
  logic [NB_W-1:0] cfg_nbeats;
  logic [LEN_W-1:0] cfg_row_step;
  logic issue;
  logic aw_pending;
  logic aw_busy;
  logic [ROW_W-1:0] wcmd_row;
  logic [LEN_W-1:0] wcmd_pos;
  logic [BW-1:0] wcmd_last_beat;
  logic all_issued;

  rsy_dd_out_sched u_sched (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_start     (job_start),
    .job_stop      (job_stop),
    .job_out_base  (job_out_base),
    .job_out_pitch (job_out_pitch),
    .job_tout      (job_tout),
    .job_c         (job_c),
    .job_desc_addr (job_desc_addr),
    .burst_count   (burst_count),
    .round_push    (round_push),
    .round_mask    (round_mask),
    .rounds_empty  (rounds_empty),
    .round_room    (round_room),
    .aw_room       (aw_room),
    .wcmd_room     (wcmd_room),
    .rec_start     (rec_start),
    .axi_awvalid   (axi_awvalid),
    .axi_awready   (axi_awready),
    .axi_awid      (axi_awid),
    .axi_awaddr    (axi_awaddr),
    .axi_awlen     (axi_awlen),
    .axi_awsize    (axi_awsize),
    .axi_awburst   (axi_awburst),
    .setup_valid   (setup_valid),
    .setup_row     (setup_row),
    .setup_pos     (setup_pos),
    .cfg_run       (cfg_run),
    .cfg_nbeats    (cfg_nbeats),
    .cfg_row_step  (cfg_row_step),
    .issue         (issue),
    .aw_pending    (aw_pending),
    .aw_busy       (aw_busy),
    .wcmd_row      (wcmd_row),
    .wcmd_pos      (wcmd_pos),
    .wcmd_last_beat(wcmd_last_beat),
    .all_issued    (all_issued)
  );

  logic [ROW_W-1:0] pick;
  logic whole;
  logic waiting;
  logic rec_start_q;
  logic recorded_q;
  logic [CW-1:0] ready_wait_q;
  logic [CW-1:0] slot_wait_q;
  logic [CW-1:0] issue_wait_q;
  logic [CW-1:0] own_wait_q;
  logic slot_stall;

  assign pick = u_sched.pick;

  // the head round's next row has a burst whole in the buffer, and nothing outside holds it back
  assign whole = burst_count[pick*CNT_W+:CNT_W] != u_sched.issued_q[pick*CNT_W+:CNT_W];
  assign waiting = cfg_run && (u_sched.head_q != '0) && whole && !all_issued && aw_room &&
      wcmd_room && !job_stop && !job_start;

  assign slot_stall = u_sched.cand_valid_q && !u_sched.free;

  // wait counters, the scheduler's own wait leaving out cycles of an AW waiting for ready
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_start_q <= 1'b0;
      recorded_q <= 1'b0;
      ready_wait_q <= '0;
      slot_wait_q <= '0;
      issue_wait_q <= '0;
      own_wait_q <= '0;
    end else begin
      rec_start_q <= rec_start;
      if (job_start) begin
        recorded_q <= 1'b0;
      end else if (rec_start) begin
        recorded_q <= 1'b1;
      end
      ready_wait_q <= (axi_awvalid && !axi_awready) ? ready_wait_q + 1'b1 : '0;
      slot_wait_q <= (u_sched.cand_valid_q && !u_sched.free) ? slot_wait_q + 1'b1 : '0;
      issue_wait_q <= (waiting && !u_sched.go) ? issue_wait_q + 1'b1 : '0;
      if (!waiting || u_sched.go) begin
        own_wait_q <= '0;
      end else if (!slot_stall) begin
        own_wait_q <= own_wait_q + 1'b1;
      end
    end
  end

  // neighbours: the assemblers, the record unit and the memory
  always_comb begin
    if (init_q) begin
      assume (!job_start && !round_push && !rec_start);
    end else begin
      // rounds only before the record, the record once per job, and a start after its B
      if (round_push) assume (round_room && !job_start && !recorded_q && !rec_start);
      if (rec_start) assume (rounds_empty && u_sched.free && !job_start && !recorded_q);
      if (job_start) assume (!(u_sched.cand_valid_q && u_sched.cand_record_q));
      if (ready_wait_q >= CW'(WAIT)) assume (axi_awready);
    end
  end

  always_comb begin
    if (rst_n) begin
      // a loaded burst or record is offered until taken, within WAIT + 1 cycles
      if (u_sched.cand_valid_q && !u_sched.free) assert (axi_awvalid);
      assert (slot_wait_q <= ready_wait_q);
      assert (slot_wait_q <= CW'(WAIT));

      // the record's AW is offered in the cycle after its start
      if (rec_start_q) assert (axi_awvalid && u_sched.cand_record_q);

      // a whole burst of the head round is loaded within WAIT + 2 cycles
      assert (own_wait_q <= CW'(2));
      assert (issue_wait_q <= CW'(WAIT + 1));

      // helper invariants
      assert (ready_wait_q <= CW'(WAIT));
      if (u_sched.cand_valid_q && u_sched.cand_offered_q) assert (slot_wait_q == ready_wait_q);
      if (u_sched.cand_valid_q && u_sched.cand_record_q) assert (recorded_q);
      if (recorded_q) assert (rounds_empty && issue_wait_q == '0);
      if (u_sched.cand_valid_q && u_sched.cand_offered_q) assert (ready_wait_q != '0);
      if (u_sched.cand_valid_q && !u_sched.cand_record_q) assert (issue_wait_q <= slot_wait_q);
      if (!u_sched.cand_valid_q && u_sched.u2_valid_q) assert (issue_wait_q <= CW'(1));
      if (u_sched.cand_valid_q && !u_sched.cand_record_q) assert (own_wait_q == '0);
      if (!u_sched.cand_valid_q && u_sched.u2_valid_q) assert (own_wait_q <= CW'(1));
      if (cfg_run) assert (!u_sched.setup_busy_q && !u_sched.start_q);
      if (u_sched.setup_last_q) assert (!u_sched.setup_busy_q && !u_sched.start_q);
    end
  end

endmodule

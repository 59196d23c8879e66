module rsy_dd_progress_w_chk (
  input logic clk,
  input logic rst_n,
  input logic cmd_valid,
  input logic read,
  input logic inflight_q,
  input logic [2:0] beat_count,
  input logic axi_wvalid,
  input logic axi_wready
);
  logic work;
  logic accept;
  int offer_gap_q;
  int gap_q;
  int ready_wait_q;

  assign work = cmd_valid || inflight_q || axi_wvalid;
  assign accept = axi_wvalid && axi_wready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_gap_q <= 0;
      gap_q <= 0;
      ready_wait_q <= 0;
    end else begin
      offer_gap_q <= (work && !axi_wvalid) ? offer_gap_q + 1 : 0;
      gap_q <= (work && !accept) ? gap_q + 1 : 0;
      ready_wait_q <= (axi_wvalid && !axi_wready) ? ready_wait_q + 1 : 0;
    end
  end

  // W offers a beat within two cycles of holding work and keeps it until taken
  a_prog_w_offer :
  assert property (@(posedge clk) disable iff (!rst_n) offer_gap_q <= 2);

  a_prog_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid && !axi_wready |=> axi_wvalid);

  // a waiting command is read unless W holds three beats or more
  a_prog_w_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && !read |-> axi_wvalid && beat_count >= 3'd3);

  // between two accepted beats W waits at most two cycles longer than the memory
  a_prog_w_gap :
  assert property (@(posedge clk) disable iff (!rst_n) gap_q <= ready_wait_q + 2);
endmodule

module rsy_dd_progress_sched_chk #(
  parameter int R = 8,
  parameter int ROW_W = 3,
  parameter int CNT_W = 6
) (
  input logic clk,
  input logic rst_n,
  input logic job_start,
  input logic job_stop,
  input logic cfg_run,
  input logic all_issued,
  input logic aw_room,
  input logic wcmd_room,
  input logic [R-1:0] head_q,
  input logic [ROW_W-1:0] pick,
  input logic [R*CNT_W-1:0] burst_count,
  input logic [R*CNT_W-1:0] issued_q,
  input logic go,
  input logic free,
  input logic cand_valid_q,
  input logic cand_record_q,
  input logic rec_start,
  input logic axi_awvalid,
  input logic axi_awready
);
  logic waiting;
  logic slot_stall;
  int slot_wait_q;
  int ready_wait_q;
  int own_wait_q;

  // the head round's next row has a whole burst and nothing outside holds it back
  assign waiting = cfg_run && (head_q != '0) && !all_issued && aw_room && wcmd_room &&
      !job_stop && !job_start &&
      (burst_count[pick*CNT_W+:CNT_W] != issued_q[pick*CNT_W+:CNT_W]);
  assign slot_stall = cand_valid_q && !free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_wait_q <= 0;
      ready_wait_q <= 0;
      own_wait_q <= 0;
    end else begin
      slot_wait_q <= slot_stall ? slot_wait_q + 1 : 0;
      ready_wait_q <= (axi_awvalid && !axi_awready) ? ready_wait_q + 1 : 0;
      if (!waiting || go) begin
        own_wait_q <= 0;
      end else if (!slot_stall) begin
        own_wait_q <= own_wait_q + 1;
      end
    end
  end

  // a loaded burst or record is offered until the memory takes it
  a_prog_aw_offer :
  assert property (@(posedge clk) disable iff (!rst_n) slot_stall |-> axi_awvalid);

  a_prog_aw_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_wait_q <= ready_wait_q);

  // the record's AW is offered in the cycle after its start
  a_prog_record_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_start |=> axi_awvalid && cand_record_q);

  // a whole burst of the head round waits at most two cycles apart from an AW ahead of it
  a_prog_issue :
  assert property (@(posedge clk) disable iff (!rst_n) own_wait_q <= 2);
endmodule

module rsy_dd_progress_rec_chk #(
  parameter int CW = 6
) (
  input logic clk,
  input logic rst_n,
  input logic job_start,
  input logic job_active,
  input logic job_invalid,
  input logic job_stop,
  input logic fetch_rows_idle,
  input logic all_issued,
  input logic rounds_empty,
  input logic [CW-1:0] outstanding_q,
  input logic record_started_q,
  input logic out_record_offer
);
  logic start_ready;

  assign start_ready = job_active && !job_start && !record_started_q && fetch_rows_idle &&
      rounds_empty && (outstanding_q == '0) && (job_invalid || all_issued || job_stop);

  // the record's AW is offered in the cycle after its conditions first hold
  a_prog_record_start :
  assert property (@(posedge clk) disable iff (!rst_n) start_ready |=> out_record_offer);
endmodule

module rsy_dd_progress_job_chk #(
  parameter int CHECK_CYCLES = 5
) (
  input logic clk,
  input logic rst_n,
  input logic regs_enable,
  input logic regs_enable_clear,
  input logic regs_abort,
  input logic regs_ring_write,
  input logic pull,
  input logic abort_busy_q,
  input logic halted,
  input logic held_q,
  input logic read_ok,
  input logic fetch_rows_idle,
  input logic out_done,
  input logic [1:0] out_done_resp,
  input logic job_active,
  input logic job_start
);
  logic quiet;
  logic done_q;
  logic idle_after_done_q;
  logic [CHECK_CYCLES-1:0] check_q;

  // software leaves the engine alone: enabled, no disabling write, abort, ring write or
  // withdrawn slot
  assign quiet = regs_enable && !regs_enable_clear && !regs_abort && !regs_ring_write && !pull
      && !abort_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      idle_after_done_q <= 1'b0;
      check_q <= '0;
    end else begin
      done_q <= out_done && job_active && (out_done_resp == 2'b00) && quiet && held_q && !halted;
      idle_after_done_q <= done_q && quiet && fetch_rows_idle;
      check_q <= {check_q[CHECK_CYCLES-2:0], read_ok} &
          {CHECK_CYCLES{!regs_abort && !regs_ring_write && !pull}};
    end
  end

  // a held descriptor starts two cycles after the previous record's B
  a_prog_job_start :
  assert property (@(posedge clk) disable iff (!rst_n) idle_after_done_q |-> job_start);

  // a descriptor is held five cycles after its last beat
  a_prog_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n) check_q[CHECK_CYCLES-1] |-> held_q);
endmodule

module rsy_dd_progress_ar_chk (
  input logic clk,
  input logic rst_n,
  input logic job_desc_req,
  input logic fetch_desc_ack,
  input logic axi_arvalid,
  input logic axi_arready
);
  int own_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_wait_q <= 0;
    end else if (!job_desc_req || fetch_desc_ack) begin
      own_wait_q <= 0;
    end else if (!(axi_arvalid && !axi_arready)) begin
      own_wait_q <= own_wait_q + 1;
    end
  end

  // a descriptor request waits one cycle of its own apart from ARs the memory holds
  a_prog_desc_ar :
  assert property (@(posedge clk) disable iff (!rst_n) own_wait_q <= 1);
endmodule

module rsy_dd_progress_tree_chk #(
  parameter int R = 8,
  parameter int LEVELS = 3
) (
  input logic clk,
  input logic rst_n,
  input logic run,
  input logic feeding_q,
  input logic draining_q,
  input logic room,
  input logic advance,
  input logic [3:0] credit_q,
  input logic [R-1:0] tree_ring_read,
  input logic [R-1:0] rtn_ring_grant,
  input logic tree_out_valid
);
  localparam int PRIME = R / 2;
  localparam int PIPE = LEVELS + 3;
  localparam int STEP = 6;
  localparam int BOUND = (PRIME + 1) * (STEP + 1) + PIPE;

  // a row waits on its ring when it lacks its pair and the ring does not hold the next beat
  logic [R-1:0] ring_wait;

  for (genvar row = 0; row < R; row++) begin : g_row
    assign ring_wait[row] = !g_reader[row].u_reader.ready &&
        ((!g_reader[row].u_reader.busy_q && g_reader[row].u_reader.queue_empty) ||
         (g_reader[row].u_reader.busy_q && !g_reader[row].u_reader.arrive_q &&
          !g_reader[row].u_reader.filled_q[g_reader[row].u_reader.slot_q]) ||
         (tree_ring_read[row] && !rtn_ring_grant[row]));
  end

  logic waiting;
  logic gap;
  logic feed;
  int own_q;
  int pipe_q;
  int step_q;

  assign waiting = |ring_wait;
  assign gap = run && (feeding_q || draining_q || credit_q != '0) && !tree_out_valid;
  assign feed = run && (feeding_q || draining_q) && room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q <= 0;
      pipe_q <= 0;
      step_q <= 0;
    end else begin
      own_q <= gap ? own_q + int'(!waiting) : 0;
      pipe_q <= (run && credit_q != '0 && !tree_out_valid) ? pipe_q + 1 : 0;
      if (!feed || advance) begin
        step_q <= 0;
      end else if (!waiting) begin
        step_q <= step_q + 1;
      end
    end
  end

  // with every ring holding its next beat the network offers a pair within BOUND cycles
  a_prog_tree_offer :
  assert property (@(posedge clk) disable iff (!rst_n) own_q <= BOUND);

  // a counted pair reaches the output within PIPE cycles
  a_prog_tree_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_q <= PIPE);

  // with room, the network advances within STEP cycles apart from ring waits
  a_prog_tree_step :
  assert property (@(posedge clk) disable iff (!rst_n) step_q <= STEP);
endmodule

bind rsy_dd_out_w rsy_dd_progress_w_chk u_progress_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .cmd_valid (cmd_valid),
  .read      (read),
  .inflight_q(inflight_q),
  .beat_count(beat_count),
  .axi_wvalid(axi_wvalid),
  .axi_wready(axi_wready)
);

bind rsy_dd_out_sched rsy_dd_progress_sched_chk #(
  .R    (R),
  .ROW_W(ROW_W),
  .CNT_W(CNT_W)
) u_progress_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .job_start    (job_start),
  .job_stop     (job_stop),
  .cfg_run      (cfg_run),
  .all_issued   (all_issued),
  .aw_room      (aw_room),
  .wcmd_room    (wcmd_room),
  .head_q       (head_q),
  .pick         (pick),
  .burst_count  (burst_count),
  .issued_q     (issued_q),
  .go           (go),
  .free         (free),
  .cand_valid_q (cand_valid_q),
  .cand_record_q(cand_record_q),
  .rec_start    (rec_start),
  .axi_awvalid  (axi_awvalid),
  .axi_awready  (axi_awready)
);

bind rsy_dd_out_rec rsy_dd_progress_rec_chk #(
  .CW(CW)
) u_progress_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .job_start       (job_start),
  .job_active      (job_active),
  .job_invalid     (job_invalid),
  .job_stop        (job_stop),
  .fetch_rows_idle (fetch_rows_idle),
  .all_issued      (all_issued),
  .rounds_empty    (rounds_empty),
  .outstanding_q   (outstanding_q),
  .record_started_q(record_started_q),
  .out_record_offer(out_record_offer)
);

bind rsy_dd_job rsy_dd_progress_job_chk u_progress_chk (
  .clk              (clk),
  .rst_n            (rst_n),
  .regs_enable      (regs_enable),
  .regs_enable_clear(regs_enable_clear),
  .regs_abort       (regs_abort),
  .regs_ring_write  (regs_ring_write),
  .pull             (pull),
  .abort_busy_q     (abort_busy_q),
  .halted           (halted),
  .held_q           (held_q),
  .read_ok          (read_ok),
  .fetch_rows_idle  (fetch_rows_idle),
  .out_done         (out_done),
  .out_done_resp    (out_done_resp),
  .job_active       (job_active),
  .job_start        (job_start)
);

bind rsy_dd_fetch_ar rsy_dd_progress_ar_chk u_progress_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .job_desc_req  (job_desc_req),
  .fetch_desc_ack(fetch_desc_ack),
  .axi_arvalid   (axi_arvalid),
  .axi_arready   (axi_arready)
);

bind rsy_dd_tree rsy_dd_progress_tree_chk #(
  .R     (R),
  .LEVELS(LEVELS)
) u_progress_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .run           (run),
  .feeding_q     (u_ctrl.feeding_q),
  .draining_q    (u_ctrl.draining_q),
  .room          (u_ctrl.room),
  .advance       (advance),
  .credit_q      (u_ctrl.credit_q),
  .tree_ring_read(tree_ring_read),
  .rtn_ring_grant(rtn_ring_grant),
  .tree_out_valid(tree_out_valid)
);

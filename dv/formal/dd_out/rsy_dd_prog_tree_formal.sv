module rsy_dd_prog_tree_formal (
  input logic clk,
  input logic job_start,
  input logic job_active,
  input logic job_invalid,
  input logic job_stop,
  input logic [3:0] job_c,
  input logic [2:0] job_k,
  input logic [24:0] job_tout,
  input logic job_narrow,
  input logic [3:0] job_shift,
  input logic [7:0] fetch_stream_valid,
  input logic [31:0] fetch_stream_word,
  input logic [39:0] fetch_stream_lane,
  input logic rtn_fill_valid,
  input logic [2:0] rtn_fill_ring,
  input logic [2:0] rtn_fill_slot,
  input logic [7:0] rtn_ring_grant,
  input logic [2047:0] rtn_ring_data,
  input logic out_tree_ready
);
  `include "rsy_dd_params.vh"

  localparam int R = RSY_DD_R;
  localparam int PIPE = 6;
  localparam int STEP = 6;
  localparam int PRIME = 4;
  localparam int BOUND = (PRIME + 1) * (STEP + 1) + PIPE;
  localparam int CW = 8;

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  logic [R-1:0] tree_slot_free;
  logic [R-1:0] tree_ring_read;
  logic [R*7-1:0] tree_ring_addr;
  logic tree_out_valid;
  logic tree_out_keep;
  logic [2*R*16-1:0] tree_out_data;
  logic [2*R-1:0] tree_out_sat;
  logic tree_wait_ring;
  logic tree_wait_out;

  // the job, fetch and ring inputs are left free
  rsy_dd_tree u_tree (
    .clk               (clk),
    .rst_n             (rst_n),
    .job_start         (job_start),
    .job_active        (job_active),
    .job_invalid       (job_invalid),
    .job_stop          (job_stop),
    .job_c             (job_c),
    .job_k             (job_k),
    .job_tout          (job_tout),
    .job_narrow        (job_narrow),
    .job_shift         (job_shift),
    .fetch_stream_valid(fetch_stream_valid),
    .fetch_stream_word (fetch_stream_word),
    .fetch_stream_lane (fetch_stream_lane),
    .rtn_fill_valid    (rtn_fill_valid),
    .rtn_fill_ring     (rtn_fill_ring),
    .rtn_fill_slot     (rtn_fill_slot),
    .rtn_ring_grant    (rtn_ring_grant),
    .rtn_ring_data     (rtn_ring_data),
    .out_tree_ready    (out_tree_ready),
    .tree_slot_free    (tree_slot_free),
    .tree_ring_read    (tree_ring_read),
    .tree_ring_addr    (tree_ring_addr),
    .tree_out_valid    (tree_out_valid),
    .tree_out_keep     (tree_out_keep),
    .tree_out_data     (tree_out_data),
    .tree_out_sat      (tree_out_sat),
    .tree_wait_ring    (tree_wait_ring),
    .tree_wait_out     (tree_wait_out)
  );

  // a row waits on its ring when it lacks its pair and the ring does not hold the next beat
  logic [R-1:0] ring_wait;

  for (genvar row = 0; row < R; row++) begin : g_row
    assign ring_wait[row] = !u_tree.g_reader[row].u_reader.ready &&
        ((!u_tree.g_reader[row].u_reader.busy_q && u_tree.g_reader[row].u_reader.queue_empty) ||
         (u_tree.g_reader[row].u_reader.busy_q && !u_tree.g_reader[row].u_reader.arrive_q &&
          !u_tree.g_reader[row].u_reader.filled_q[u_tree.g_reader[row].u_reader.slot_q]) ||
         (tree_ring_read[row] && !rtn_ring_grant[row]));
  end

  // own cycles a row still needs for its pair: load, grant and arrival per missing beat
  logic [R-1:0][3:0] need;

  for (genvar row = 0; row < R; row++) begin : g_need
    logic [2:0] pair_beats;
    logic [2:0] missing;

    // with no beat held the start lane is not known yet, so a straddle is assumed
    assign pair_beats = ((u_tree.g_reader[row].u_reader.straddle ||
        u_tree.g_reader[row].u_reader.avail_q == '0) && !u_tree.last) ? 3'd2 : 3'd1;
    assign missing = (3'(u_tree.g_reader[row].u_reader.avail_q) >= pair_beats) ? 3'd0 :
        pair_beats - 3'(u_tree.g_reader[row].u_reader.avail_q);
    assign need[row] = (missing == 3'd0) ? 4'd0 :
        4'(3 * missing) - (u_tree.g_reader[row].u_reader.arrive_q ? 4'd2 :
        u_tree.g_reader[row].u_reader.busy_q ? 4'd1 : 4'd0);

    // reader invariants
    always_comb begin
      if (rst_n) begin
        assert (u_tree.g_reader[row].u_reader.avail_q <= 3'd4);
        assert (u_tree.g_reader[row].u_reader.write_q ==
            u_tree.g_reader[row].u_reader.head_q + u_tree.g_reader[row].u_reader.avail_q[1:0]);
        if (u_tree.g_reader[row].u_reader.arrive_q) begin
          assert (u_tree.g_reader[row].u_reader.avail_q <= 3'd3);
          assert (u_tree.g_reader[row].u_reader.busy_q);
        end
      end
    end
  end

  // pairs between the feed and the output buffer
  logic [3:0] flight;
  logic [3:0] skipped;
  logic [3:0] counted_flight;

  assign flight = 4'(u_tree.u_ctrl.feed_valid) + 4'(u_tree.g_step[1].out_valid) +
      4'(u_tree.g_step[2].out_valid) + 4'(u_tree.g_step[3].out_valid) + 4'(u_tree.u_round.out_valid);
  assign skipped = 4'(u_tree.u_ctrl.skip_left_q - u_tree.u_ctrl.prime_left_q);
  assign counted_flight = flight - skipped;

  // a stage holds a counted pair when the uncounted ones are all older
  logic [4:0] stage_valid;
  logic [4:0] stage_counted;

  assign stage_valid = {u_tree.u_round.out_valid, u_tree.g_step[3].out_valid,
      u_tree.g_step[2].out_valid, u_tree.g_step[1].out_valid, u_tree.u_ctrl.feed_valid};

  for (genvar stage = 0; stage < 5; stage++) begin : g_stage
    logic [3:0] older;

    always_comb begin
      older = '0;
      for (int up = stage + 1; up < 5; up++) older = older + 4'(stage_valid[up]);
    end

    assign stage_counted[stage] = stage_valid[stage] && older >= skipped;
  end

  logic work;
  logic waiting;
  logic feed;
  logic [CW-1:0] pipe_q;
  logic [CW-1:0] step_q;
  logic gap;
  logic [CW-1:0] own_q;
  logic [2:0] adv_q;

  assign work = u_tree.run &&
      (u_tree.u_ctrl.feeding_q || u_tree.u_ctrl.draining_q || u_tree.u_ctrl.credit_q != '0);
  assign waiting = |ring_wait;
  assign gap = work && !tree_out_valid;
  assign feed = u_tree.run && (u_tree.u_ctrl.feeding_q || u_tree.u_ctrl.draining_q) && u_tree.u_ctrl.room;

  // the oldest counted pair bounds the time since the last offer
  logic [CW-1:0] reach;

  always_comb begin
    reach = '0;
    for (int stage = 0; stage < 5; stage++) begin
      if (stage_counted[stage]) reach = CW'(stage);
    end
    if (u_tree.u_obuf.count != '0) reach = CW'(5);
    if (u_tree.u_obuf.head_q) reach = CW'(6);
  end

  // wait counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_q <= '0;
      step_q <= '0;
      own_q <= '0;
      adv_q <= '0;
    end else begin
      own_q <= gap ? own_q + CW'(!waiting) : '0;
      adv_q <= gap ? adv_q + 3'(u_tree.advance && u_tree.u_ctrl.credit_q == '0) : '0;
      pipe_q <= (u_tree.run && u_tree.u_ctrl.credit_q != '0 && !tree_out_valid) ? pipe_q + 1'b1 : '0;
      if (!feed || u_tree.advance) begin
        step_q <= '0;
      end else if (!waiting) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // with every ring holding its next beat the network offers a pair within BOUND cycles
      assert (own_q <= CW'(BOUND));

      // a counted pair reaches the output within PIPE cycles
      assert (pipe_q <= CW'(PIPE));

      // with room and every ring holding its next beat, the network advances within STEP cycles
      assert (step_q <= CW'(STEP));

      // helper invariants
      if (u_tree.u_ctrl.credit_q == '0) begin
        assert (own_q <= CW'(STEP + 1) * CW'(adv_q) + step_q);
        assert (4'(adv_q) + 4'(u_tree.u_ctrl.prime_left_q) <= 4'(PRIME));
      end else begin
        assert (own_q <= CW'(STEP + 1) * CW'(adv_q) + pipe_q);
        assert (adv_q <= 3'(PRIME + 1));
      end
      assert (pipe_q <= reach);
      for (int row = 0; row < R; row++) begin
        if (step_q != '0) assert (step_q + CW'(need[row]) <= CW'(STEP));
      end
      if (u_tree.u_ctrl.setup_q[0]) assert (!u_tree.u_ctrl.ready_q);
      if (u_tree.u_ctrl.setup_q[1]) assert (!u_tree.u_ctrl.run_q);
      if (pipe_q != '0) assert (u_tree.u_ctrl.credit_q != '0);
      assert (u_tree.u_ctrl.credit_q <= 4'd9);
      assert (u_tree.u_ctrl.credit_q == counted_flight + 4'(u_tree.u_obuf.count) + 4'(u_tree.u_obuf.head_q));
      assert (u_tree.u_obuf.count <= 4'd8);
      assert (u_tree.u_ctrl.skip_left_q <= 4'd4);
      assert (u_tree.u_ctrl.prime_left_q <= u_tree.u_ctrl.skip_left_q);
      assert (skipped <= flight);
      if (u_tree.u_ctrl.prime_left_q != '0) assert (skipped == flight);
      if (u_tree.u_ctrl.draining_q) assert (!u_tree.u_ctrl.feeding_q && u_tree.u_ctrl.drain_left_q != '0);
    end
  end

endmodule

module rsy_dd_out_block_formal (
  input logic clk,
  input logic axi_awready,
  input logic job_start,
  input logic job_invalid,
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
  input logic rec_start,
  input logic out_done
);
  `include "rsy_dd_params.vh"

  localparam int R = RSY_DD_R;
  localparam int ROW_W = RSY_DD_ROW_W;
  localparam int BEAT_SHIFT = RSY_DD_LOG2_BEAT_S16 + 1;
  localparam int BA_W = RSY_DD_AXI_AW - BEAT_SHIFT;
  localparam int BW = RSY_DD_BURST_W;
  localparam int LEN_W = RSY_DD_BURST_W + 1;
  localparam int NB_W = RSY_DD_LEN_W - RSY_DD_LOG2_BEAT_S16;
  localparam int BLOCK_BEATS = RSY_DD_BURST_BEATS;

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

  // job control as rsy_dd_job drives it, and the record as rsy_dd_out_rec starts it
  logic active_q;
  logic job_active;
  logic job_active_past_q;
  logic job_stop_past_q;
  logic record_started_q;
  logic [39:0] out_base_q;
  logic [31:0] out_pitch_q;
  logic [24:0] tout_q;
  logic [3:0] c_q;
  logic [39:0] desc_addr_q;
  logic invalid_q;

  assign job_active = job_start || active_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      job_active_past_q <= 1'b0;
      job_stop_past_q <= 1'b0;
      record_started_q <= 1'b0;
    end else begin
      active_q <= job_active && !out_done;
      job_active_past_q <= job_active;
      job_stop_past_q <= job_stop;
      if (job_start) begin
        record_started_q <= 1'b0;
      end else if (rec_start) begin
        record_started_q <= 1'b1;
      end
    end
    out_base_q <= job_out_base;
    out_pitch_q <= job_out_pitch;
    tout_q <= job_tout;
    c_q <= job_c;
    desc_addr_q <= job_desc_addr;
    invalid_q <= job_invalid;
  end

  always_comb begin
    if (init_q) begin
      assume (!job_start && !job_stop && !round_push && !rec_start && !out_done);
    end else begin
      if (job_start) assume (!job_active_past_q && !job_stop);
      if (!job_start) begin
        assume (job_out_base == out_base_q && job_out_pitch == out_pitch_q &&
                job_tout == tout_q && job_c == c_q && job_desc_addr == desc_addr_q &&
                job_invalid == invalid_q);
      end
      if (job_stop && !job_stop_past_q) assume (job_active_past_q);
      if (job_stop_past_q && !job_start) assume (job_stop);

      // rounds come from the assemblers of a valid running job, with room
      if (round_push) begin
        assume (job_active && !job_start && !invalid_q && cfg_run && round_room);
        assume (!job_stop && !record_started_q && !rec_start);
        assume (round_mask != '0);
      end

      // the record starts once per job, alone on a free address slot, with the rounds drained
      if (rec_start) begin
        assume (job_active && !job_start && !record_started_q && rounds_empty);
        assume (invalid_q || all_issued || job_stop);
        assume (u_sched.free && !u_sched.go);
      end

      // the record's B ends the job
      if (out_done) assume (record_started_q && !rec_start && job_active && !job_start &&
                            !u_sched.cand_valid_q);
    end

    assume (job_desc_addr[5:0] == 6'd0);
    if (job_start && !job_invalid) begin
      assume (job_out_base[5:0] == 6'd0 && job_out_pitch[5:0] == 6'd0);
      assume (job_c >= 4'(RSY_DD_C_LOG2_MIN) && job_c <= 4'(RSY_DD_C_LOG2_MAX));
      assume (job_tout != 25'd0 && job_tout[RSY_DD_LOG2_BEAT_S16-1:0] == '0);
      assume (job_tout <= 25'(1 << RSY_DD_LEN_LOG2_MAX));
      assume ({job_tout, 1'b0} <= {1'b0, job_out_pitch});
    end
  end

  // 3: every output and record burst stays in its 512-byte block
  always_comb begin
    if (rst_n && axi_awvalid) begin
      assert (axi_awaddr[BEAT_SHIFT-1:0] == '0);
      assert (axi_awlen[7:BW] == '0);
      assert (32'(axi_awaddr[RSY_DD_BLOCK_SHIFT-1:BEAT_SHIFT]) + 32'(axi_awlen) < BLOCK_BEATS);
      assert (axi_awid == RSY_DD_WRITE_ID && axi_awsize == RSY_DD_AXI_SIZE &&
              axi_awburst == RSY_DD_BURST_INCR);
    end
  end

  // helper invariants that carry the induction
  logic [ROW_W-1:0] row_index;
  logic [BW-1:0] row_low;
  logic [LEN_W-1:0] row_len;

  always_comb begin
    if (rst_n) begin
      // only a valid running job holds rounds, and its rows are set up
      if (!rounds_empty) assert (cfg_run && !invalid_q && job_active && !record_started_q);
      if (cfg_run && !invalid_q) assert (cfg_nbeats != '0);
      if (u_sched.cand_valid_q && !u_sched.cand_record_q) begin
        assert (job_active && !invalid_q && !record_started_q);
      end
      if (u_sched.cand_valid_q && u_sched.cand_record_q) assert (job_active && record_started_q);

      for (int row = 0; row < R; row++) begin
        row_low = u_sched.next_addr_q[row*BA_W+:BW];
        row_len = u_sched.len_q[row*LEN_W+:LEN_W];
        // rows already set up, or every row once the set-up is done
        if (!invalid_q && (cfg_run ||
            (u_sched.setup_busy_q && ROW_W'(row) < u_sched.setup_row_q) ||
            (u_sched.setup_last_q && row != R - 1))) begin
          assert (row_len != '0);
          assert (32'(row_low) + 32'(row_len) <= BLOCK_BEATS);
          if (!u_sched.last_q[row]) assert (u_sched.rest_q[row*NB_W+:NB_W] != '0);
        end
      end

      if (u_sched.u2_valid_q && !invalid_q) assert (u_sched.u2_left_q != '0);
      if (u_sched.setup_last_q && !invalid_q) begin
        assert (u_sched.u2_valid_q && u_sched.u2_row_q == ROW_W'(R - 1) && !cfg_run);
      end
      if ((u_sched.setup_busy_q || u_sched.start_q) && !invalid_q) begin
        assert (!cfg_run && !u_sched.setup_last_q);
      end
      if (u_sched.cand_valid_q && !u_sched.cand_record_q && !u_sched.cand_last_q) begin
        assert (u_sched.cand_rest_q != '0);
      end
      if (u_sched.cand_valid_q) begin
        assert (32'(axi_awaddr[RSY_DD_BLOCK_SHIFT-1:BEAT_SHIFT]) + 32'(axi_awlen) < BLOCK_BEATS);
        assert (axi_awaddr[BEAT_SHIFT-1:0] == '0 && axi_awlen[7:BW] == '0);
      end
    end
  end

endmodule

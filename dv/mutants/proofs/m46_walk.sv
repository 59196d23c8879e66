`include "rsy_dd_params.vh"

module m46_walk (
  input wire clk,
  input wire rst_n,
  input wire job_start,
  input wire job_active,
  input wire job_invalid,
  input wire job_stop,
  input wire [RSY_DD_AXI_AW-1:0] job_in_base,
  input wire [RSY_DD_PITCH_W-1:0] job_in_pitch,
  input wire [RSY_DD_LEN_W-1:0] job_len,
  input wire [RSY_DD_LEN_W-1:0] job_tout,
  input wire [3:0] job_c,
  input wire [3:0] job_s,
  input wire [RSY_DD_K_W-1:0] job_k,
  input wire job_narrow,
  input wire job_table,
  input wire [RSY_DD_R-1:0] gen_room,
  input wire tab_rd_ready,
  input wire [RSY_DD_R*RSY_DD_OFFSET_W-1:0] tab_rd_data
);
  localparam R = RSY_DD_R;
  localparam QW = RSY_DD_CROW_W - RSY_DD_LOG2R;
  localparam BEAT_SHIFT = RSY_DD_LOG2_BEAT_S16 + 1;
  localparam BA_W = RSY_DD_AXI_AW - BEAT_SHIFT;
  localparam NB_W = RSY_DD_LEN_W + 2 - BEAT_SHIFT;
  localparam LW = RSY_DD_LANE_W;
  localparam [1:0] SL_READY = 2'd3;

  // outputs of each copy
  wire gold_tab_rd_valid;
  wire [QW-2:0] gold_tab_rd_beat;
  wire gold_tab_rd_half;
  wire gold_tab_rd_last;
  wire [R-1:0] gold_walk_reserve;
  wire [R-1:0] gold_walk_write;
  wire [BA_W-1:0] gold_walk_beat;
  wire [NB_W-1:0] gold_walk_beats;
  wire [LW-1:0] gold_walk_lane;
  wire gold_walk_range;
  wire gold_walk_range_next;

  wire gate_tab_rd_valid;
  wire [QW-2:0] gate_tab_rd_beat;
  wire gate_tab_rd_half;
  wire gate_tab_rd_last;
  wire [R-1:0] gate_walk_reserve;
  wire [R-1:0] gate_walk_write;
  wire [BA_W-1:0] gate_walk_beat;
  wire [NB_W-1:0] gate_walk_beats;
  wire [LW-1:0] gate_walk_lane;
  wire gate_walk_range;
  wire gate_walk_range_next;

  rsy_dd_fetch_walk_gold gold (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_start      (job_start),
    .job_active     (job_active),
    .job_invalid    (job_invalid),
    .job_stop       (job_stop),
    .job_in_base    (job_in_base),
    .job_in_pitch   (job_in_pitch),
    .job_len        (job_len),
    .job_tout       (job_tout),
    .job_c          (job_c),
    .job_s          (job_s),
    .job_k          (job_k),
    .job_narrow     (job_narrow),
    .job_table      (job_table),
    .gen_room       (gen_room),
    .tab_rd_ready   (tab_rd_ready),
    .tab_rd_data    (tab_rd_data),
    .tab_rd_valid   (gold_tab_rd_valid),
    .tab_rd_beat    (gold_tab_rd_beat),
    .tab_rd_half    (gold_tab_rd_half),
    .tab_rd_last    (gold_tab_rd_last),
    .walk_reserve   (gold_walk_reserve),
    .walk_write     (gold_walk_write),
    .walk_beat      (gold_walk_beat),
    .walk_beats     (gold_walk_beats),
    .walk_lane      (gold_walk_lane),
    .walk_range     (gold_walk_range),
    .walk_range_next(gold_walk_range_next)
  );

  rsy_dd_fetch_walk_gate gate (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_start      (job_start),
    .job_active     (job_active),
    .job_invalid    (job_invalid),
    .job_stop       (job_stop),
    .job_in_base    (job_in_base),
    .job_in_pitch   (job_in_pitch),
    .job_len        (job_len),
    .job_tout       (job_tout),
    .job_c          (job_c),
    .job_s          (job_s),
    .job_k          (job_k),
    .job_narrow     (job_narrow),
    .job_table      (job_table),
    .gen_room       (gen_room),
    .tab_rd_ready   (tab_rd_ready),
    .tab_rd_data    (tab_rd_data),
    .tab_rd_valid   (gate_tab_rd_valid),
    .tab_rd_beat    (gate_tab_rd_beat),
    .tab_rd_half    (gate_tab_rd_half),
    .tab_rd_last    (gate_tab_rd_last),
    .walk_reserve   (gate_walk_reserve),
    .walk_write     (gate_walk_write),
    .walk_beat      (gate_walk_beat),
    .walk_beats     (gate_walk_beats),
    .walk_lane      (gate_walk_lane),
    .walk_range     (gate_walk_range),
    .walk_range_next(gate_walk_range_next)
  );

  // the check starts in reset
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;
  always @(*) if (init_q) assume (!rst_n);

  // cycles since the reset release, held at 2
  reg [1:0] since_reset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset_q <= 2'd0;
    else if (since_reset_q != 2'd2) since_reset_q <= since_reset_q + 2'd1;
  end

  // Job control resets these three low and raises them only in the cycle after start_go, which
  // needs held_q, itself low in reset. They are low in reset and in the first two cycles after
  // its release, as proof m46_job shows on rsy_dd_job.
  always @(*) if (since_reset_q != 2'd2) assume (!job_start && !job_active && !job_table);

  // register groups of the two copies
  wire start_same = (gold.start_q == gate.start_q);
  wire setup_same = (gold.setup_q == gate.setup_q);
  wire walk_same = (gold.run_q == gate.run_q) && (gold.group_q == gate.group_q) &&
      (gold.row_q == gate.row_q) && (gold.slice_state_q == gate.slice_state_q) &&
      (gold.slice_q == gate.slice_q) && (gold.walk_range == gate.walk_range);
  wire pipe_same = (gold.v1_q == gate.v1_q) && (gold.p1_q == gate.p1_q) &&
      (gold.in_row1_q == gate.in_row1_q) && (gold.i1_q == gate.i1_q) &&
      (gold.j1_q == gate.j1_q) && (gold.v2_q == gate.v2_q) && (gold.p2_q == gate.p2_q) &&
      (gold.start2_q == gate.start2_q) && (gold.sum2_q == gate.sum2_q) &&
      (gold.carry2_q == gate.carry2_q) && (gold.v3_q == gate.v3_q) &&
      (gold.p3_q == gate.p3_q) && (gold.high_sum3_q == gate.high_sum3_q) &&
      (gold.high_carry3_q == gate.high_carry3_q) && (gold.high_in3_q == gate.high_in3_q) &&
      (gold.low3_q == gate.low3_q) && (gold.byte3_q == gate.byte3_q) &&
      (gold.beats3_q == gate.beats3_q) && (gold.lane3_q == gate.lane3_q) &&
      (gold.v4_q == gate.v4_q) && (gold.p4_q == gate.p4_q) &&
      (gold.beat4_q == gate.beat4_q) && (gold.beats4_q == gate.beats4_q) &&
      (gold.lane4_q == gate.lane4_q);
  wire start_config_same = (gold.tout_q == gate.tout_q) && (gold.len_q == gate.len_q) &&
      (gold.k_q == gate.k_q) && (gold.narrow_q == gate.narrow_q) &&
      (gold.pitch_q == gate.pitch_q) && (gold.base_q == gate.base_q) &&
      (gold.last_q == gate.last_q);
  wire setup_config_same = (gold.pitch3_q == gate.pitch3_q) &&
      (gold.bytes_m1_q == gate.bytes_m1_q) && (gold.limit_q == gate.limit_q) &&
      (gold.limit_neg_q == gate.limit_neg_q);
  wire quiet = !gold.run_q && !gold.v1_q && !gold.v2_q && !gold.v3_q && !gold.v4_q;
  wire at_origin = (gold.group_q == {QW{1'b0}}) && (gold.row_q == 0) &&
      (gold.slice_state_q == SL_READY);
  wire common = start_same && setup_same && walk_same && pipe_same;

  // States after reset. The gate copy's start_q may leave reset high, and its setup then
  // loads the job constants from the idle job inputs. Those constants may differ while the
  // walk is quiet, until a start reloads them and its setup follows.
  wire first_cycle = !gold.start_q && !gold.setup_q && !gate.setup_q && walk_same &&
      pipe_same && quiet && at_origin;
  wire second_cycle = start_same && !gold.setup_q && walk_same && pipe_same && quiet &&
      at_origin;
  wire equal = common && start_config_same && setup_config_same;
  wire config_apart = common && quiet && !gold.setup_q;
  wire setup_apart = common && quiet && gold.setup_q && start_config_same;

  always @(*) begin
    case (since_reset_q)
      2'd0: assert (first_cycle);
      2'd1: assert (second_cycle);
      default: assert (equal || config_apart || setup_apart);
    endcase
  end

  // tab_rd_last is read by the table buffer only together with tab_rd_valid
  always @(*) begin
    assert (gold_tab_rd_valid == gate_tab_rd_valid);
    assert (!gold_tab_rd_valid || (gold_tab_rd_last == gate_tab_rd_last));
    assert (gold_tab_rd_beat == gate_tab_rd_beat);
    assert (gold_tab_rd_half == gate_tab_rd_half);
    assert (gold_walk_reserve == gate_walk_reserve);
    assert (gold_walk_write == gate_walk_write);
    assert (gold_walk_beat == gate_walk_beat);
    assert (gold_walk_beats == gate_walk_beats);
    assert (gold_walk_lane == gate_walk_lane);
    assert (gold_walk_range == gate_walk_range);
    assert (gold_walk_range_next == gate_walk_range_next);
  end
endmodule

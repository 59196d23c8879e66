module rsy_pref_arb (
  clk,
  rst_n,
  arb_launch,
  arb_take,
  gen_req,
  gen_job,
  gen_horizon,
  arb_base,
  arb_busy,
  win_valid,
  win_any,
  win_index,
  win_ready,
  win_job
);
  `include "rsy_params.vh"

  localparam TL_W = RSY_NBINS_W + 2;
  localparam KW = 16;
  localparam H = RSY_H;
  localparam LW = RSY_LANE_W;

  // two compare levels per stage
  localparam STAGES = (RSY_LOG2H + 1) / 2;

  input wire clk;
  input wire rst_n;
  input wire arb_launch;
  input wire arb_take;
  input wire [H-1:0] gen_req;
  input wire [H-1:0] gen_job;
  input wire [H*TL_W-1:0] gen_horizon;
  input wire [TL_W-1:0] arb_base;
  output wire arb_busy;
  output reg win_valid;
  output reg win_any;
  output reg [LW-1:0] win_index;
  output reg win_ready;
  output reg win_job;

  // the horizon difference is split at the key's sign bit: the low part is
  // taken at the snapshot and the high part, with its borrow, in the key stage
  localparam LOW_W = KW - 1;
  localparam HIGH_W = TL_W - LOW_W;

  reg delta_valid_q;
  reg [H-1:0] delta_req_q;
  reg [H*LOW_W-1:0] low_delta_q;
  reg [H-1:0] low_borrow_q;
  reg [H*HIGH_W-1:0] horizon_high_q;
  reg [HIGH_W-1:0] base_high_q;
  reg key_valid_q;
  reg [H-1:0] leaf_req_q;
  reg [H*KW-1:0] leaf_key_q;

  wire [H*LOW_W-1:0] low_delta;
  wire [H-1:0] low_borrow;
  wire [H*HIGH_W-1:0] horizon_high;
  wire [H*LW-1:0] leaf_index;
  wire [H*KW-1:0] leaf_key;
  wire [STAGES:0] stage_busy;

  // keys are horizons relative to the last winner, saturated to KW bits and biased unsigned
  genvar lane;
  generate
    for (lane = 0; lane < H; lane = lane + 1) begin : g_key
      wire [TL_W-1:0] horizon;
      wire [LOW_W:0] low_diff;
      wire [HIGH_W-1:0] high_diff;
      wire [TL_W-1:0] delta;
      wire high_zero;
      wire high_ones;
      wire [KW-1:0] clipped;

      assign horizon = gen_horizon[lane*TL_W+:TL_W];
      assign low_diff = {1'b0, horizon[LOW_W-1:0]} - {1'b0, arb_base[LOW_W-1:0]};
      assign low_delta[lane*LOW_W+:LOW_W] = low_diff[LOW_W-1:0];
      assign low_borrow[lane] = low_diff[LOW_W];
      assign horizon_high[lane*HIGH_W+:HIGH_W] = horizon[TL_W-1:LOW_W];
      assign high_diff = horizon_high_q[lane*HIGH_W+:HIGH_W] - base_high_q -
          {{(HIGH_W - 1) {1'b0}}, low_borrow_q[lane]};
      assign delta = {high_diff, low_delta_q[lane*LOW_W+:LOW_W]};
      assign high_zero = (delta[TL_W-1:KW-1] == {(TL_W - KW + 1) {1'b0}});
      assign high_ones = (delta[TL_W-1:KW-1] == {(TL_W - KW + 1) {1'b1}});
      assign clipped = (high_zero || high_ones) ? delta[KW-1:0] :
          (delta[TL_W-1] ? {1'b1, {(KW - 1) {1'b0}}} : {1'b0, {(KW - 1) {1'b1}}});
      assign leaf_key[lane*KW+:KW] = {!clipped[KW-1], clipped[KW-2:0]};
      assign leaf_index[lane*LW+:LW] = lane[LW-1:0];
    end
  endgenerate

  // snapshot, then keys
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_valid_q <= 1'b0;
      delta_req_q <= {H{1'b0}};
      low_delta_q <= {(H * LOW_W) {1'b0}};
      low_borrow_q <= {H{1'b0}};
      horizon_high_q <= {(H * HIGH_W) {1'b0}};
      base_high_q <= {HIGH_W{1'b0}};
      key_valid_q <= 1'b0;
      leaf_req_q <= {H{1'b0}};
      leaf_key_q <= {(H * KW) {1'b0}};
    end else begin
      delta_valid_q <= arb_launch;
      if (arb_launch) begin
        delta_req_q <= gen_req;
        low_delta_q <= low_delta;
        low_borrow_q <= low_borrow;
        horizon_high_q <= horizon_high;
        base_high_q <= arb_base[TL_W-1:LOW_W];
      end
      key_valid_q <= delta_valid_q;
      if (delta_valid_q) begin
        leaf_req_q <= delta_req_q;
        leaf_key_q <= leaf_key;
      end
    end
  end

  assign stage_busy[0] = delta_valid_q || key_valid_q;

  // each stage keeps a quarter of its entries, the last one keeps one
  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam N = H >> (2 * stage);
      localparam OUT = (N >= 4) ? N / 4 : 1;

      // the last stage also carries each entry's request and job, taken
      // now, so that the winner's leave the tree with its index
      localparam XW = (stage == STAGES - 1) ? LW + 2 : LW;

      wire in_valid;
      wire [N-1:0] in_req;
      wire [N*KW-1:0] in_key;
      wire [N*LW-1:0] in_index;
      wire [N*XW-1:0] min_index;
      wire [OUT-1:0] pick_req;
      wire [OUT*KW-1:0] pick_key;
      wire [OUT*XW-1:0] pick_index;

      if (stage == 0) begin : g_first
        assign in_valid = key_valid_q;
        assign in_req   = leaf_req_q;
        assign in_key   = leaf_key_q;
        assign in_index = leaf_index;
      end else begin : g_next
        assign in_valid = g_stage[stage-1].g_reg.out_valid_q;
        assign in_req   = g_stage[stage-1].g_reg.out_req_q;
        assign in_key   = g_stage[stage-1].g_reg.out_key_q;
        assign in_index = g_stage[stage-1].g_reg.out_index_q;
      end

      if (stage == STAGES - 1) begin : g_state
        genvar entry;
        for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
          wire [LW-1:0] index;

          assign index = in_index[entry*LW+:LW];
          assign min_index[entry*XW+:XW] = {gen_req[index], gen_job[index], index};
        end
      end else begin : g_plain
        assign min_index = in_index;
      end

      rsy_pref_min #(
        .N  (N),
        .OUT(OUT),
        .KW (KW),
        .IW (XW)
      ) u_min (
        .in_valid (in_req),
        .in_key   (in_key),
        .in_index (min_index),
        .out_valid(pick_req),
        .out_key  (pick_key),
        .out_index(pick_index)
      );

      // the last stage feeds the winner register directly
      if (stage < STAGES - 1) begin : g_reg
        reg out_valid_q;
        reg [OUT-1:0] out_req_q;
        reg [OUT*KW-1:0] out_key_q;
        reg [OUT*LW-1:0] out_index_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            out_valid_q <= 1'b0;
            out_req_q   <= {OUT{1'b0}};
            out_key_q   <= {(OUT * KW) {1'b0}};
            out_index_q <= {(OUT * LW) {1'b0}};
          end else begin
            out_valid_q <= in_valid;
            if (in_valid) begin
              out_req_q   <= pick_req;
              out_key_q   <= pick_key;
              out_index_q <= pick_index;
            end
          end
        end

        assign stage_busy[stage+1] = out_valid_q;
      end else begin : g_last
        // the winner's key is not needed once it has won
        /* verilator lint_off UNUSEDSIGNAL */
        wire [OUT*KW-1:0] last_key;
        /* verilator lint_on UNUSEDSIGNAL */

        assign last_key = pick_key;
        assign stage_busy[stage+1] = 1'b0;
      end
    end
  endgenerate

  assign arb_busy = (|stage_busy) || win_valid;

  // The winner waits here until it is granted or dropped. Its request and job
  // are sampled a cycle early, which keeps the generators' state out of the
  // grant. Without a grant a request falls only by a kill, which the grant
  // still takes live, and the job then stays put.
  wire last_valid;
  wire [LW+1:0] last_pick;

  assign last_valid = g_stage[STAGES-1].in_valid;
  assign last_pick  = g_stage[STAGES-1].pick_index[LW+1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid <= 1'b0;
      win_any   <= 1'b0;
      win_index <= {LW{1'b0}};
    end else if (last_valid) begin
      win_valid <= 1'b1;
      win_any   <= g_stage[STAGES-1].pick_req[0];
      win_index <= last_pick[LW-1:0];
    end else if (arb_take) begin
      win_valid <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_ready <= 1'b0;
      win_job   <= 1'b0;
    end else if (last_valid) begin
      win_ready <= last_pick[LW+1];
      win_job   <= last_pick[LW];
    end else begin
      win_ready <= gen_req[win_index];
      win_job   <= gen_job[win_index];
    end
  end

endmodule

module rsy_pref_arb (
  clk,
  rst_n,
  arb_launch,
  arb_take,
  gen_req,
  gen_horizon,
  arb_base,
  arb_busy,
  win_valid,
  win_any,
  win_index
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
  input wire [H*TL_W-1:0] gen_horizon;
  input wire [TL_W-1:0] arb_base;
  output wire arb_busy;
  output reg win_valid;
  output reg win_any;
  output reg [LW-1:0] win_index;

  reg delta_valid_q;
  reg [H-1:0] delta_req_q;
  reg [H*TL_W-1:0] leaf_delta_q;
  reg key_valid_q;
  reg [H-1:0] leaf_req_q;
  reg [H*KW-1:0] leaf_key_q;

  wire [H*TL_W-1:0] leaf_delta;
  wire [H*LW-1:0] leaf_index;
  wire [H*KW-1:0] leaf_key;
  wire [STAGES:0] stage_busy;

  // keys are horizons relative to the last winner, saturated to KW bits and biased unsigned
  genvar lane;
  generate
    for (lane = 0; lane < H; lane = lane + 1) begin : g_key
      wire [TL_W-1:0] delta;
      wire high_zero;
      wire high_ones;
      wire [KW-1:0] clipped;

      assign leaf_delta[lane*TL_W+:TL_W] = gen_horizon[lane*TL_W+:TL_W] - arb_base;
      assign delta = leaf_delta_q[lane*TL_W+:TL_W];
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
      leaf_delta_q <= {(H * TL_W) {1'b0}};
      key_valid_q <= 1'b0;
      leaf_req_q <= {H{1'b0}};
      leaf_key_q <= {(H * KW) {1'b0}};
    end else begin
      delta_valid_q <= arb_launch;
      if (arb_launch) begin
        delta_req_q  <= gen_req;
        leaf_delta_q <= leaf_delta;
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

      wire in_valid;
      wire [N-1:0] in_req;
      wire [N*KW-1:0] in_key;
      wire [N*LW-1:0] in_index;
      wire [OUT-1:0] pick_req;
      wire [OUT*KW-1:0] pick_key;
      wire [OUT*LW-1:0] pick_index;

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

      rsy_pref_min #(
        .N  (N),
        .OUT(OUT),
        .KW (KW),
        .IW (LW)
      ) u_min (
        .in_valid (in_req),
        .in_key   (in_key),
        .in_index (in_index),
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

  // the winner waits here until it is granted or dropped
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid <= 1'b0;
      win_any   <= 1'b0;
      win_index <= {LW{1'b0}};
    end else if (g_stage[STAGES-1].in_valid) begin
      win_valid <= 1'b1;
      win_any   <= g_stage[STAGES-1].pick_req[0];
      win_index <= g_stage[STAGES-1].pick_index[LW-1:0];
    end else if (arb_take) begin
      win_valid <= 1'b0;
    end
  end

endmodule

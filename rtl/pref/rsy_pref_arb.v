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
  localparam MID = H / 4;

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

  reg key_valid_q;
  reg [H-1:0] leaf_req_q;
  reg [H*KW-1:0] leaf_key_q;
  reg mid_valid_q;
  reg [MID-1:0] mid_req_q;
  reg [MID*KW-1:0] mid_key_q;
  reg [MID*LW-1:0] mid_index_q;

  wire [H*LW-1:0] leaf_index;
  wire [H*KW-1:0] leaf_key;
  wire [MID-1:0] mid_req;
  wire [MID*KW-1:0] mid_key;
  wire [MID*LW-1:0] mid_index;
  wire top_req;
  // the winner's key is not needed once it has won
  /* verilator lint_off UNUSEDSIGNAL */
  wire [KW-1:0] top_key;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LW-1:0] top_index;

  assign arb_busy = key_valid_q || mid_valid_q || win_valid;

  // keys are horizons relative to the last winner, saturated to KW bits and biased unsigned
  genvar lane;
  generate
    for (lane = 0; lane < H; lane = lane + 1) begin : g_key
      wire [TL_W-1:0] delta;
      wire high_zero;
      wire high_ones;
      wire [KW-1:0] clipped;

      assign delta = gen_horizon[lane*TL_W+:TL_W] - arb_base;
      assign high_zero = (delta[TL_W-1:KW-1] == {(TL_W - KW + 1) {1'b0}});
      assign high_ones = (delta[TL_W-1:KW-1] == {(TL_W - KW + 1) {1'b1}});
      assign clipped = (high_zero || high_ones) ? delta[KW-1:0] :
          (delta[TL_W-1] ? {1'b1, {(KW - 1) {1'b0}}} : {1'b0, {(KW - 1) {1'b1}}});
      assign leaf_key[lane*KW+:KW] = {!clipped[KW-1], clipped[KW-2:0]};
      assign leaf_index[lane*LW+:LW] = lane[LW-1:0];
    end
  endgenerate

  // snapshot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid_q <= 1'b0;
      leaf_req_q  <= {H{1'b0}};
      leaf_key_q  <= {(H * KW) {1'b0}};
    end else begin
      key_valid_q <= arb_launch;
      if (arb_launch) begin
        leaf_req_q <= gen_req;
        leaf_key_q <= leaf_key;
      end
    end
  end

  // first two levels
  rsy_pref_min #(
    .N  (H),
    .OUT(MID),
    .KW (KW),
    .IW (LW)
  ) u_min_leaf (
    .in_valid (leaf_req_q),
    .in_key   (leaf_key_q),
    .in_index (leaf_index),
    .out_valid(mid_req),
    .out_key  (mid_key),
    .out_index(mid_index)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_valid_q <= 1'b0;
      mid_req_q   <= {MID{1'b0}};
      mid_key_q   <= {(MID * KW) {1'b0}};
      mid_index_q <= {(MID * LW) {1'b0}};
    end else begin
      mid_valid_q <= key_valid_q;
      if (key_valid_q) begin
        mid_req_q   <= mid_req;
        mid_key_q   <= mid_key;
        mid_index_q <= mid_index;
      end
    end
  end

  // remaining levels
  rsy_pref_min #(
    .N  (MID),
    .OUT(1),
    .KW (KW),
    .IW (LW)
  ) u_min_top (
    .in_valid (mid_req_q),
    .in_key   (mid_key_q),
    .in_index (mid_index_q),
    .out_valid(top_req),
    .out_key  (top_key),
    .out_index(top_index)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid <= 1'b0;
      win_any   <= 1'b0;
      win_index <= {LW{1'b0}};
    end else if (mid_valid_q) begin
      win_valid <= 1'b1;
      win_any   <= top_req;
      win_index <= top_index;
    end else if (arb_take) begin
      win_valid <= 1'b0;
    end
  end

endmodule

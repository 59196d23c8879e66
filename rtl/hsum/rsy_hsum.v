module rsy_hsum (
  clk,
  rst_n,
  lkp_term_valid,
  lkp_term_slot,
  lkp_term_bin,
  lkp_term_last,
  lkp_term_nodata,
  lkp_term_data,
  hsum_valid,
  hsum_slot,
  hsum_bin,
  hsum_last,
  hsum_nodata,
  hsum_sum
);
  `include "rsy_params.vh"

  localparam LV = RSY_LEVELS;
  localparam SW = RSY_SUM_W;
  localparam PW = RSY_P_W;
  localparam SIDE_W = 1 + RSY_BIN_W + 1 + 1;

  input wire clk;
  input wire rst_n;
  input wire lkp_term_valid;
  input wire lkp_term_slot;
  input wire [RSY_BIN_W-1:0] lkp_term_bin;
  input wire lkp_term_last;
  input wire lkp_term_nodata;
  input wire [RSY_H*PW-1:0] lkp_term_data;
  output wire hsum_valid;
  output wire hsum_slot;
  output wire [RSY_BIN_W-1:0] hsum_bin;
  output wire hsum_last;
  output wire hsum_nodata;
  output wire [LV*SW-1:0] hsum_sum;

  // sum of level L leaves its chain adder after stage L
  wire [LV*SW-1:0] level_sum;

  genvar level;
  genvar term;
  generate
    for (level = 1; level <= LV; level = level + 1) begin : g_level
      localparam COUNT = 1 << (level - 1);
      localparam STRIDE = RSY_H >> level;

      wire [SW-1:0] odd_sum;

      if (level == 1) begin : g_first
        wire [2*PW-1:0] first_terms;

        // lanes H/2 and H
        assign first_terms = {lkp_term_data[(RSY_H-1)*PW+:PW], lkp_term_data[(RSY_H/2-1)*PW+:PW]};

        rsy_hsum_tree #(
          .COUNT(2),
          .IN_W (PW),
          .OUT_W(SW)
        ) u_tree (
          .clk  (clk),
          .terms(first_terms),
          .sum  (odd_sum)
        );

        assign level_sum[SW-1:0] = odd_sum;
      end else begin : g_nested
        wire [COUNT*PW-1:0] odd_terms;
        reg [SW-1:0] chain_q;

        // odd multiples of H/2^L
        for (term = 0; term < COUNT; term = term + 1) begin : g_term
          assign odd_terms[term*PW+:PW] = lkp_term_data[((2*term+1)*STRIDE-1)*PW+:PW];
        end

        rsy_hsum_tree #(
          .COUNT(COUNT),
          .IN_W (PW),
          .OUT_W(SW)
        ) u_tree (
          .clk  (clk),
          .terms(odd_terms),
          .sum  (odd_sum)
        );

        always @(posedge clk) begin
          chain_q <= level_sum[(level-2)*SW+:SW] + odd_sum;
        end

        assign level_sum[(level-1)*SW+:SW] = chain_q;
      end

      // align to the deepest level
      if (level == LV) begin : g_last_level
        assign hsum_sum[(level-1)*SW+:SW] = level_sum[(level-1)*SW+:SW];
      end else begin : g_align
        reg [(LV-level)*SW-1:0] align_q;

        if (LV - level == 1) begin : g_one
          always @(posedge clk) begin
            align_q <= level_sum[(level-1)*SW+:SW];
          end
        end else begin : g_many
          always @(posedge clk) begin
            align_q <= {align_q[(LV-level-1)*SW-1:0], level_sum[(level-1)*SW+:SW]};
          end
        end

        assign hsum_sum[(level-1)*SW+:SW] = align_q[(LV-level)*SW-1-:SW];
      end
    end
  endgenerate

  // item fields ride alongside the adders
  reg [LV-1:0] valid_q;
  reg [LV*SIDE_W-1:0] side_q;
  wire [SIDE_W-1:0] side_in;

  assign side_in = {lkp_term_slot, lkp_term_bin, lkp_term_last, lkp_term_nodata};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {LV{1'b0}};
    end else begin
      valid_q <= {valid_q[LV-2:0], lkp_term_valid};
    end
  end

  always @(posedge clk) begin
    side_q <= {side_q[(LV-1)*SIDE_W-1:0], side_in};
  end

  assign hsum_valid = valid_q[LV-1];
  assign {hsum_slot, hsum_bin, hsum_last, hsum_nodata} = side_q[LV*SIDE_W-1-:SIDE_W];

endmodule

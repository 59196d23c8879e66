module rsy_lookup_chk (
  clk,
  rst_n,
  credit_q,
  issue,
  issue_bin,
  cand_credit_return,
  lane_count,
  pref_ring_alloc,
  pref_ring_landed,
  pref_ring_rdptr,
  lkp_ring_release,
  lkp_rd_valid,
  pref_rd_grant,
  pref_rd_dvalid,
  lkp_term_valid,
  lkp_term_slot,
  lkp_term_bin,
  lkp_term_last,
  lkp_term_nodata,
  lkp_term_data,
  lkp_charge_valid
);
  `include "rsy_params.vh"

  parameter COUNT_W = 4;

  localparam H = RSY_H;
  localparam RS = RSY_RING_SLOTS;

  input wire clk;
  input wire rst_n;
  input wire [RSY_CREDIT_W-1:0] credit_q;
  input wire issue;
  input wire issue_bin;
  input wire [1:0] cand_credit_return;
  input wire [H*COUNT_W-1:0] lane_count;
  input wire [H*RS-1:0] pref_ring_alloc;
  input wire [H*RS-1:0] pref_ring_landed;
  input wire [H*RSY_SLOT_W-1:0] pref_ring_rdptr;
  input wire [H-1:0] lkp_ring_release;
  input wire [H-1:0] lkp_rd_valid;
  input wire [H-1:0] pref_rd_grant;
  input wire [H-1:0] pref_rd_dvalid;
  input wire lkp_term_valid;
  input wire lkp_term_slot;
  input wire [RSY_BIN_W-1:0] lkp_term_bin;
  input wire lkp_term_last;
  input wire lkp_term_nodata;
  input wire [H*RSY_P_W-1:0] lkp_term_data;
  input wire lkp_charge_valid;

  function automatic bit all_lanes_hold(input logic [H*COUNT_W-1:0] counts);
    for (int lane = 0; lane < H; lane++) begin
      if (counts[lane*COUNT_W+:COUNT_W] == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit released_unlanded(
    input logic [H-1:0] release_mask, input logic [H*RS-1:0] alloc, input logic [H*RS-1:0] landed,
    input logic [H*RSY_SLOT_W-1:0] rdptr);
    for (int ring = 0; ring < H; ring++) begin
      if (release_mask[ring]) begin
        int slot;
        slot = ring * RS + rdptr[ring*RSY_SLOT_W+:RSY_SLOT_W];
        if (!alloc[slot] || !landed[slot]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // credit
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_q <= RSY_CFIFO_DEPTH);

  a_credit_spent_only_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> credit_q != 0);

  a_credit_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    {1'b0, credit_q} + cand_credit_return - issue <= RSY_CFIFO_DEPTH);

  // issue and lanes
  a_issue_lanes_hold :
  assert property (@(posedge clk) disable iff (!rst_n) issue_bin |-> all_lanes_hold(lane_count));

  a_release_landed :
  assert property (@(posedge clk) disable iff (!rst_n) !released_unlanded(
    lkp_ring_release, pref_ring_alloc, pref_ring_landed, pref_ring_rdptr
  ));

  a_read_data_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n) pref_rd_dvalid == $past(
    lkp_rd_valid & pref_rd_grant
  ));

  // items of a job leave in bin order, and last ends each job exactly once
  logic expect_slot;
  logic [RSY_BIN_W-1:0] expect_bin;
  logic in_job;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_slot <= 1'b0;
      expect_bin <= '0;
      in_job <= 1'b0;
    end else if (lkp_term_valid) begin
      if (lkp_term_last) begin
        expect_slot <= !lkp_term_slot;
        expect_bin <= '0;
        in_job <= 1'b0;
      end else begin
        expect_bin <= lkp_term_bin + 1'b1;
        in_job <= 1'b1;
      end
    end
  end

  a_item_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    lkp_term_valid |-> (lkp_term_slot == expect_slot) && (lkp_term_bin == expect_bin));

  a_terms_known :
  assert property (@(posedge clk) disable iff (!rst_n) lkp_term_valid |-> !$isunknown(
    lkp_term_data
  ));

  a_nodata_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    lkp_term_valid && lkp_term_nodata |-> lkp_term_last);

  a_charge_once_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) lkp_charge_valid |-> !$past(
    lkp_charge_valid
  ));

endmodule

module rsy_lookup_lane_chk (
  clk,
  rst_n,
  entry_pop,
  entry_valid,
  entry_count,
  state_q,
  rd_dvalid,
  inflight_q,
  win_valid_q,
  slide,
  inflight_parity_q,
  index_q
);
  parameter DEPTH = 8;
  parameter DEPTH_W = 3;

  input wire clk;
  input wire rst_n;
  input wire entry_pop;
  input wire entry_valid;
  input wire [DEPTH_W:0] entry_count;
  input wire [1:0] state_q;
  input wire rd_dvalid;
  input wire inflight_q;
  input wire [1:0] win_valid_q;
  input wire slide;
  input wire inflight_parity_q;
  input wire [4:0] index_q;

  localparam [1:0] ST_RUN = 2'd2;

  a_entry_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) entry_pop |-> entry_valid);

  a_entry_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) entry_count <= DEPTH);

  a_data_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_dvalid && (state_q == ST_RUN) |-> inflight_q);

  a_window_word_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    inflight_q && rd_dvalid && (state_q == ST_RUN) |-> !win_valid_q[inflight_parity_q]);

  a_slide_no_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
    slide && inflight_q && rd_dvalid |-> inflight_parity_q != index_q[4]);

endmodule

bind rsy_lookup rsy_lookup_chk #(
  .COUNT_W(LANE_DEPTH_W + 1)
) u_lookup_chk (
  .clk               (clk),
  .rst_n             (rst_n),
  .credit_q          (credit_q),
  .issue             (issue),
  .issue_bin         (issue_bin),
  .cand_credit_return(cand_credit_return),
  .lane_count        (lane_count),
  .pref_ring_alloc   (pref_ring_alloc),
  .pref_ring_landed  (pref_ring_landed),
  .pref_ring_rdptr   (pref_ring_rdptr),
  .lkp_ring_release  (lkp_ring_release),
  .lkp_rd_valid      (lkp_rd_valid),
  .pref_rd_grant     (pref_rd_grant),
  .pref_rd_dvalid    (pref_rd_dvalid),
  .lkp_term_valid    (lkp_term_valid),
  .lkp_term_slot     (lkp_term_slot),
  .lkp_term_bin      (lkp_term_bin),
  .lkp_term_last     (lkp_term_last),
  .lkp_term_nodata   (lkp_term_nodata),
  .lkp_term_data     (lkp_term_data),
  .lkp_charge_valid  (lkp_charge_valid)
);

bind rsy_lookup_lane rsy_lookup_lane_chk #(
  .DEPTH  (DEPTH),
  .DEPTH_W(DEPTH_W)
) u_lane_chk (
  .clk              (clk),
  .rst_n            (rst_n),
  .entry_pop        (entry_pop),
  .entry_valid      (entry_valid),
  .entry_count      (entry_count),
  .state_q          (state_q),
  .rd_dvalid        (rd_dvalid),
  .inflight_q       (inflight_q),
  .win_valid_q      (win_valid_q),
  .slide            (slide),
  .inflight_parity_q(inflight_parity_q),
  .index_q          (index_q[4:0])
);

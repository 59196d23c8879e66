module rsy_pref_ring_chk (
  input logic clk,
  input logic rst_n,
  input logic alloc_valid,
  input logic land_valid,
  input logic [2:0] land_slot,
  input logic release_valid,
  input logic ring_free,
  input logic [3:0] wrptr_q,
  input logic [3:0] rdptr_q,
  input logic [7:0] alloc_q,
  input logic [7:0] landed_q,
  input logic [7:0] first_q
);
  logic [7:0] span;

  // slots between rdptr and wrptr are exactly the allocated ones
  always_comb begin
    for (int slot = 0; slot < 8; slot++) begin
      span[slot] = 4'((slot - rdptr_q[2:0]) & 7) < 4'(wrptr_q - rdptr_q);
    end
  end

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> ring_free && !alloc_q[wrptr_q[2:0]]);

  a_land_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    land_valid |-> alloc_q[land_slot] && !landed_q[land_slot]);

  a_release_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> alloc_q[rdptr_q[2:0]] && landed_q[rdptr_q[2:0]]);

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) 4'(wrptr_q - rdptr_q) <= 4'd8);

  a_span :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_q == span);

  a_state_in_span :
  assert property (@(posedge clk) disable iff (!rst_n) ((landed_q | first_q) & ~alloc_q) == 8'd0);
endmodule

bind rsy_pref_ring rsy_pref_ring_chk u_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .alloc_valid  (alloc_valid),
  .land_valid   (land_valid),
  .land_slot    (land_slot),
  .release_valid(release_valid),
  .ring_free    (ring_free),
  .wrptr_q      (wrptr_q),
  .rdptr_q      (rdptr_q),
  .alloc_q      (alloc_q),
  .landed_q     (landed_q),
  .first_q      (first_q)
);

module rsy_pref_chk #(
  parameter int H = 32,
  parameter int PAIR_W = 4,
  parameter int LANE_W = 5,
  parameter int BURST_BEATS = 4,
  parameter int WIDE = 1
) (
  input logic clk,
  input logic rst_n,
  input logic axi_arvalid,
  input logic axi_arready,
  input logic [6:0] axi_arid,
  input logic [39:0] axi_araddr,
  input logic [7:0] axi_arlen,
  input logic [2:0] axi_arsize,
  input logic [1:0] axi_arburst,
  input logic sched_ar_valid,
  input logic [6:0] sched_ar_id,
  input logic pref_sched_ar_ready,
  input logic [1:0] sched_slot_kill,
  input logic pref_tag_valid,
  input logic [5:0] pref_tag_id,
  input logic [LANE_W-1:0] pref_tag_ring,
  input logic [2:0] pref_tag_slot,
  input logic rtn_tag_free_valid,
  input logic [5:0] rtn_tag_free_id,
  input logic rtn_land_valid,
  input logic [LANE_W-1:0] rtn_land_ring,
  input logic [2:0] rtn_land_slot,
  input logic rtn_land_job,
  input logic rtn_wr_valid,
  input logic [PAIR_W-1:0] rtn_wr_pair,
  input logic [1:0] rtn_wr_bank,
  input logic [5:0] rtn_wr_addr,
  input logic [H*8-1:0] pref_ring_alloc,
  input logic [H*8-1:0] pref_ring_landed,
  input logic [H*3-1:0] pref_ring_rdptr,
  input logic [H-1:0] lkp_ring_release,
  input logic grant,
  input logic [H-1:0] gen_req,
  input logic [H-1:0] gen_job,
  input logic [LANE_W-1:0] win_index,
  input logic win_job
);
  logic [63:0] tag_busy_q;
  logic [BURST_BEATS-1:0] written_q[H][8];
  logic [7:0] length_q[H][8];

  // ring word written by the router
  logic [LANE_W-1:0] wr_ring;
  logic [2:0] wr_slot;
  logic [2:0] wr_beat;
  logic [BURST_BEATS-1:0] wr_mask;
  logic [BURST_BEATS-1:0] land_mask;
  logic [BURST_BEATS-1:0] full_mask;

  assign wr_ring = rtn_wr_addr[5] ? LANE_W'(H - 1 - int'(rtn_wr_pair)) : LANE_W'(rtn_wr_pair);
  assign wr_slot = rtn_wr_addr[4:2];
  assign wr_beat = WIDE ? {1'b0, rtn_wr_addr[1:0]} : {rtn_wr_addr[1:0], rtn_wr_bank[1]};
  assign wr_mask = rtn_wr_valid ? BURST_BEATS'(1) << wr_beat : '0;
  assign land_mask = written_q[rtn_land_ring][rtn_land_slot] |
      ((rtn_wr_valid && wr_ring == rtn_land_ring && wr_slot == rtn_land_slot) ? wr_mask : '0);
  assign full_mask = BURST_BEATS'((1 << (int'(length_q[rtn_land_ring][rtn_land_slot]) + 1)) - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= '0;
    end else begin
      if (rtn_tag_free_valid) tag_busy_q[rtn_tag_free_id] <= 1'b0;
      if (pref_tag_valid) tag_busy_q[pref_tag_id] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pref_tag_valid) begin
      written_q[pref_tag_ring][pref_tag_slot] <= '0;
      length_q[pref_tag_ring][pref_tag_slot] <= axi_arlen;
    end
    if (rtn_wr_valid) begin
      written_q[wr_ring][wr_slot] <= written_q[wr_ring][wr_slot] | wr_mask;
    end
  end

  // read address channel
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && !axi_arready |=> axi_arvalid &&
        $stable({axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst}));

  a_ar_reset :
  assert property (@(posedge clk) !rst_n |-> !axi_arvalid);

  a_ar_spectrum_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    pref_tag_valid |-> axi_arid == {1'b0, pref_tag_id} && axi_araddr[7:0] == 8'd0 &&
        axi_arlen < 8'(BURST_BEATS) && axi_arburst == 2'b01);

  a_desc_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_ar_valid && pref_sched_ar_ready |=> axi_arvalid && axi_arid == $past(sched_ar_id));

  // the grant reads the winner's request and job a cycle old
  a_grant_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant |-> gen_req[win_index] && gen_job[win_index] == win_job);

  // tags
  a_tag_free_on_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) pref_tag_valid |-> !tag_busy_q[pref_tag_id]);

  a_tag_busy_on_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    rtn_tag_free_valid |-> tag_busy_q[rtn_tag_free_id]);

  a_land_with_free :
  assert property (@(posedge clk) disable iff (!rst_n) rtn_land_valid == rtn_tag_free_valid);

  // ring slots
  a_write_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    rtn_wr_valid |-> pref_ring_alloc[wr_ring*8+wr_slot] && !pref_ring_landed[wr_ring*8+wr_slot]);

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    rtn_wr_valid |-> (written_q[wr_ring][wr_slot] & wr_mask) == '0);

  a_write_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    rtn_wr_valid |-> wr_beat <= length_q[wr_ring][wr_slot]);

  a_land_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    rtn_land_valid |-> pref_ring_alloc[rtn_land_ring*8+rtn_land_slot] &&
        !pref_ring_landed[rtn_land_ring*8+rtn_land_slot]);

  // a landing with missing beats is allowed only for a job that is being killed. The slot is
  // fixed per property, because rtn_land_job changes in the cycles the kill is awaited.
  for (genvar slot = 0; slot < 2; slot++) begin : g_land_slot
    a_land_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
      rtn_land_valid && rtn_land_job == slot && land_mask != full_mask
          |-> ##[0:3] sched_slot_kill[slot]);
  end

  for (genvar ring = 0; ring < H; ring++) begin : g_ring
    a_release_landed :
    assert property (@(posedge clk) disable iff (!rst_n)
      lkp_ring_release[ring] |-> pref_ring_landed[ring*8+pref_ring_rdptr[ring*3+:3]]);
  end
endmodule

bind rsy_pref rsy_pref_chk #(
  .H          (RSY_H),
  .PAIR_W     (RSY_PAIR_W),
  .LANE_W     (RSY_LANE_W),
  .BURST_BEATS(RSY_BURST_BEATS),
  .WIDE       (RSY_AXI_DW == 2 * RSY_RAM_DW)
) u_chk (
  .*
);

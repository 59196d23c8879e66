module rsy_dd_fetch_chk #(
  parameter int R = 16,
  parameter int RW = 4,
  parameter int TW = 6,
  parameter int BW = 3,
  parameter int NB = 21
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
  input logic job_start,
  input logic job_stop,
  input logic job_desc_req,
  input logic job_next_table,
  input logic rtn_tag_free,
  input logic [TW-1:0] rtn_tag_free_id,
  input logic [R-1:0] tree_slot_free,
  input logic fetch_desc_ack,
  input logic fetch_tag_valid,
  input logic [TW-1:0] fetch_tag_id,
  input logic [RW-1:0] fetch_tag_ring,
  input logic [2:0] fetch_tag_slot,
  input logic [BW-1:0] fetch_tag_word,
  input logic [R-1:0] fetch_stream_valid,
  input logic fetch_range,
  input logic fetch_table_error,
  input logic fetch_rows_idle,
  input logic fetch_idle,
  input logic tag_all_free,
  input logic halt_q,
  input logic walk_range_next,
  input logic tab_error_next,
  input logic [R-1:0] gen_grant,
  input logic [R*3-1:0] gen_slot,
  input logic [R-1:0] walk_reserve,
  input logic [R-1:0] walk_write,
  input logic [NB-1:0] walk_beats
);
  `include "rsy_dd_params.vh"

  localparam int BEAT_SHIFT = RSY_DD_LOG2_BEAT_S16 + 1;

  logic [RSY_DD_RD_TAGS-1:0] busy_q;
  logic offered_q;
  logic row_offer;

  // tags between AR acceptance and their free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      if (rtn_tag_free) busy_q[rtn_tag_free_id] <= 1'b0;
      if (fetch_tag_valid) busy_q[fetch_tag_id] <= 1'b1;
    end
  end

  // an AR offered in the previous cycle and not taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) offered_q <= 1'b0;
    else offered_q <= axi_arvalid && !axi_arready;
  end

  assign row_offer = axi_arvalid && !offered_q && (axi_arid < 7'(RSY_DD_RD_TAGS));

  // per ring: next slot and slots filled and not yet left
  logic [2:0] slot_q[R];
  logic [3:0] used_q[R];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ring = 0; ring < R; ring++) begin
        slot_q[ring] <= '0;
        used_q[ring] <= '0;
      end
    end else if (job_start) begin
      for (int ring = 0; ring < R; ring++) begin
        slot_q[ring] <= '0;
        used_q[ring] <= '0;
      end
    end else begin
      for (int ring = 0; ring < R; ring++) begin
        if (fetch_tag_valid && (32'(fetch_tag_ring) == ring)) slot_q[ring] <= slot_q[ring] + 3'd1;
        used_q[ring] <= used_q[ring] + 4'(fetch_tag_valid && (32'(fetch_tag_ring) == ring)) -
            4'(tree_slot_free[ring]);
      end
    end
  end

  // per ring: the oldest slot owned, slots owned from their grant to their free, and how
  // many of those have their AR accepted
  logic [2:0] oldest_q[R];
  logic [3:0] owned_q[R];
  logic [3:0] issued_q[R];
  logic [R-1:0] reserve_q[4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ring = 0; ring < R; ring++) begin
        oldest_q[ring] <= '0;
        owned_q[ring] <= '0;
        issued_q[ring] <= '0;
      end
    end else if (job_start) begin
      for (int ring = 0; ring < R; ring++) begin
        oldest_q[ring] <= '0;
        owned_q[ring] <= '0;
        issued_q[ring] <= '0;
      end
    end else begin
      for (int ring = 0; ring < R; ring++) begin
        logic accept;
        accept = fetch_tag_valid && (32'(fetch_tag_ring) == ring);
        if (tree_slot_free[ring]) oldest_q[ring] <= oldest_q[ring] + 3'd1;
        owned_q[ring] <= owned_q[ring] + 4'(gen_grant[ring]) - 4'(tree_slot_free[ring]);
        issued_q[ring] <= issued_q[ring] + 4'(accept) - 4'(tree_slot_free[ring]);
      end
    end
  end

  // the walker's rows, four cycles from reservation to write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < 4; stage++) reserve_q[stage] <= '0;
    end else begin
      for (int stage = 0; stage < 4; stage++) begin
        reserve_q[stage] <= job_start ? '0 : (stage == 0) ? walk_reserve : reserve_q[stage-1];
      end
    end
  end

  for (genvar ring = 0; ring < R; ring++) begin : g_own
    a_slot_given_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      gen_grant[ring] && !job_start |->
        owned_q[ring] < 4'd8 && gen_slot[ring*3+:3] == oldest_q[ring] + owned_q[ring][2:0]);

    a_slot_freed_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
      tree_slot_free[ring] && !job_start |-> issued_q[ring] != 4'd0);
  end

  a_slot_issued_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_tag_valid && !job_start |->
      issued_q[fetch_tag_ring] < owned_q[fetch_tag_ring] &&
        fetch_tag_slot == oldest_q[fetch_tag_ring] + issued_q[fetch_tag_ring][2:0]);

  a_start_rows_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> fetch_rows_idle);

  a_walk_write :
  assert property (@(posedge clk) disable iff (!rst_n) walk_write == reserve_q[3]);

  a_walk_start :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> walk_reserve == '0);

  a_walk_beats :
  assert property (@(posedge clk) disable iff (!rst_n) walk_write != '0 |-> walk_beats != '0);

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && !axi_arready |=> axi_arvalid && $stable(axi_arid) && $stable(axi_araddr) &&
      $stable(axi_arlen));

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> (axi_arsize == RSY_DD_AXI_SIZE) && (axi_arburst == RSY_DD_BURST_INCR) &&
      (axi_araddr[BEAT_SHIFT-1:0] == '0));

  a_ar_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> 32'(axi_araddr[RSY_DD_BLOCK_SHIFT-1:BEAT_SHIFT]) + 32'(axi_arlen) <
      32'(RSY_DD_BURST_BEATS));

  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> (axi_arid < 7'(RSY_DD_RD_TAGS)) || (axi_arid == RSY_DD_DESC_ID) ||
      (axi_arid == RSY_DD_TABLE_ID));

  a_desc_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && (axi_arid == RSY_DD_DESC_ID) |->
      (axi_arlen == 8'(RSY_DD_DESC_BEATS - 1)) && (axi_araddr[5:0] == '0));

  a_desc_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_desc_ack == (axi_arvalid && axi_arready && (axi_arid == RSY_DD_DESC_ID)));

  a_desc_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && !offered_q && (axi_arid == RSY_DD_DESC_ID) |-> $past(job_desc_req));

  a_tag_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_tag_valid == (axi_arvalid && axi_arready && (axi_arid < 7'(RSY_DD_RD_TAGS))));

  a_tag_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_tag_valid |-> (7'(fetch_tag_id) == axi_arid) &&
      (fetch_tag_word == axi_araddr[RSY_DD_BLOCK_SHIFT-1:BEAT_SHIFT]));

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_tag_valid && !job_start |-> fetch_tag_slot == slot_q[fetch_tag_ring]);

  a_slots_used :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_tag_valid && !job_start |-> used_q[fetch_tag_ring] < 4'd8);

  a_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_tag_valid |-> !busy_q[fetch_tag_id]);

  a_tag_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rtn_tag_free |-> busy_q[rtn_tag_free_id]);

  a_stream_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fetch_stream_valid));

  a_stream_offer :
  assert property (@(posedge clk) disable iff (!rst_n) |fetch_stream_valid |-> row_offer);

  a_no_row_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_offer |-> !$past(job_stop) || $past(job_start));

  a_no_row_after_halt :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_offer |-> !$past(halt_q || walk_range_next || tab_error_next));

  a_range_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_range |-> $past(walk_range_next));

  a_table_error_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_table_error |-> $past(tab_error_next));

  a_rows_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_rows_idle |-> (busy_q == '0) && !(axi_arvalid && (axi_arid < 7'(RSY_DD_RD_TAGS))));

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_idle |-> fetch_rows_idle && !axi_arvalid);

  // a held table descriptor is busy from its first cycle, ahead of its first table read
  a_held_table_busy :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(job_next_table) |-> !fetch_idle);

  a_tags_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_all_free |-> (busy_q == '0) && !(axi_arvalid && (axi_arid < 7'(RSY_DD_RD_TAGS))));
endmodule

bind rsy_dd_fetch rsy_dd_fetch_chk #(
  .R (RSY_DD_R),
  .RW(RSY_DD_ROW_W),
  .TW(RSY_DD_TAG_W),
  .BW(RSY_DD_BURST_W),
  .NB(NB_W)
) u_fetch_chk (
  .clk               (clk),
  .rst_n             (rst_n),
  .axi_arvalid       (axi_arvalid),
  .axi_arready       (axi_arready),
  .axi_arid          (axi_arid),
  .axi_araddr        (axi_araddr),
  .axi_arlen         (axi_arlen),
  .axi_arsize        (axi_arsize),
  .axi_arburst       (axi_arburst),
  .job_start         (job_start),
  .job_stop          (job_stop),
  .job_desc_req      (job_desc_req),
  .job_next_table    (job_next_table),
  .rtn_tag_free      (rtn_tag_free),
  .rtn_tag_free_id   (rtn_tag_free_id),
  .tree_slot_free    (tree_slot_free),
  .fetch_desc_ack    (fetch_desc_ack),
  .fetch_tag_valid   (fetch_tag_valid),
  .fetch_tag_id      (fetch_tag_id),
  .fetch_tag_ring    (fetch_tag_ring),
  .fetch_tag_slot    (fetch_tag_slot),
  .fetch_tag_word    (fetch_tag_word),
  .fetch_stream_valid(fetch_stream_valid),
  .fetch_range       (fetch_range),
  .fetch_table_error (fetch_table_error),
  .fetch_rows_idle   (fetch_rows_idle),
  .fetch_idle        (fetch_idle),
  .tag_all_free      (tag_all_free),
  .halt_q            (halt_q),
  .walk_range_next   (walk_range_next),
  .tab_error_next    (tab_error_next),
  .gen_grant         (gen_grant),
  .gen_slot          (gen_slot),
  .walk_reserve      (walk_reserve),
  .walk_write        (walk_write),
  .walk_beats        (walk_beats)
);

module rsy_dd_fetch_gen_chk (
  input logic clk,
  input logic rst_n,
  input logic job_start,
  input logic walk_reserve,
  input logic walk_write,
  input logic gen_grant,
  input logic gen_req,
  input logic slot_free,
  input logic [1:0] wr_ptr_q,
  input logic [1:0] rd_ptr_q,
  input logic [1:0] reserved_q,
  input logic [3:0] free_q
);
  a_grant_req :
  assert property (@(posedge clk) disable iff (!rst_n) gen_grant |-> gen_req);

  a_reserve_room :
  assert property (@(posedge clk) disable iff (!rst_n) walk_reserve |-> reserved_q < 2'd2);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_write |-> 2'(wr_ptr_q - rd_ptr_q) < 2'd2);

  a_queue_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) 2'(wr_ptr_q - rd_ptr_q) <= reserved_q);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_q <= 4'd8);

  a_slot_free_used :
  assert property (@(posedge clk) disable iff (!rst_n) slot_free && !job_start |-> free_q != 4'd8);
endmodule

bind rsy_dd_fetch_gen rsy_dd_fetch_gen_chk u_gen_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .job_start   (job_start),
  .walk_reserve(walk_reserve),
  .walk_write  (walk_write),
  .gen_grant   (gen_grant),
  .gen_req     (gen_req),
  .slot_free   (slot_free),
  .wr_ptr_q    (wr_ptr_q),
  .rd_ptr_q    (rd_ptr_q),
  .reserved_q  (reserved_q),
  .free_q      (free_q)
);

module rsy_dd_fetch_table_chk (
  input logic clk,
  input logic rst_n,
  input logic rtn_table_valid,
  input logic order_valid,
  input logic order_ready,
  input logic tab_take,
  input logic req_half_q,
  input logic run_half_q,
  input logic flip,
  input logic job_go,
  input logic job_next_table,
  input logic job_next_wait,
  input logic tab_rd_valid,
  input logic tab_rd_ready,
  input logic beat_keep
);
  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rtn_table_valid |-> order_valid);

  a_run_take_going :
  assert property (@(posedge clk) disable iff (!rst_n)
    tab_take && (req_half_q == run_half_q) && !flip |-> job_go);

  a_held_take_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    tab_take && (req_half_q != run_half_q) |-> job_next_table || flip);

  a_held_take_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    tab_take && (req_half_q != run_half_q) && !flip |-> !job_next_wait);

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) tab_take |-> order_ready);

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) tab_rd_valid && tab_rd_ready |-> !beat_keep);
endmodule

bind rsy_dd_fetch_table rsy_dd_fetch_table_chk u_table_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .rtn_table_valid(rtn_table_valid),
  .order_valid    (order_valid),
  .order_ready    (order_ready),
  .tab_take       (tab_take),
  .req_half_q     (req_half_q),
  .run_half_q     (run_half_q),
  .flip           (flip),
  .job_go         (job_go),
  .job_next_table (job_next_table),
  .job_next_wait  (job_next_wait),
  .tab_rd_valid   (tab_rd_valid),
  .tab_rd_ready   (tab_rd_ready),
  .beat_keep      (beat_keep)
);

module rsy_dd_fetch_arb_chk #(
  parameter int R = 16,
  parameter int RW = 4,
  parameter int KW = 4
) (
  input logic clk,
  input logic rst_n,
  input logic job_start,
  input logic job_go,
  input logic [R-1:0] gen_req,
  input logic [R*KW-1:0] gen_key,
  input logic [R-1:0] gen_grant,
  input logic [R-1:0] leaf_req,
  input logic pick_valid,
  input logic [RW-1:0] pick_ring,
  input logic win_valid,
  input logic [RW-1:0] win_ring,
  input logic [R-1:0] win_onehot,
  input logic row_take,
  input logic row_valid,
  input logic [1:0] count_q
);
  logic least;

  // the picked ring holds no more slots than any other candidate, ties to the lower ring
  always_comb begin
    least = leaf_req[pick_ring];
    for (int other = 0; other < R; other++) begin
      if (leaf_req[other] && (gen_key[other*KW+:KW] < gen_key[32'(pick_ring)*KW+:KW])) begin
        least = 1'b0;
      end
      if (leaf_req[other] && (gen_key[other*KW+:KW] == gen_key[32'(pick_ring)*KW+:KW]) &&
          (other < 32'(pick_ring))) begin
        least = 1'b0;
      end
    end
  end

  a_pick_least :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> least);

  a_pick_any :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid == (leaf_req != '0));

  a_win_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
    win_valid |-> win_onehot == (R'(1) << win_ring));

  a_win_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    win_valid && job_go && !job_start |-> gen_req[win_ring]);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gen_grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (gen_grant & ~gen_req) == '0);

  a_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    |gen_grant |-> job_go && win_valid && (count_q < 2'd2));

  a_grant_made :
  assert property (@(posedge clk) disable iff (!rst_n)
    win_valid && job_go && (count_q < 2'd2) |-> |gen_grant);

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) row_take |-> row_valid);

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= 2'd2);

  a_queue_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    !job_go || job_start |=> (count_q == 2'd0) && !win_valid);
endmodule

bind rsy_dd_fetch_arb rsy_dd_fetch_arb_chk #(
  .R (RSY_DD_R),
  .RW(RSY_DD_ROW_W),
  .KW(KW)
) u_arb_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .job_start (job_start),
  .job_go    (job_go),
  .gen_req   (gen_req),
  .gen_key   (gen_key),
  .gen_grant (gen_grant),
  .leaf_req  (leaf_req),
  .pick_valid(pick_valid),
  .pick_ring (pick_ring),
  .win_valid (win_valid),
  .win_ring  (win_ring),
  .win_onehot(win_onehot),
  .row_take  (row_take),
  .row_valid (row_valid),
  .count_q   (count_q)
);

module rsy_ring_formal (
  input logic clk,
  input logic rst_n,
  input logic [1:0] req,
  input logic [2:0] req_len,
  input logic req_job,
  input logic req_first,
  input logic rvalid,
  input logic rdesc,
  input logic [5:0] rtag,
  input logic [1:0] rresp,
  input logic [1:0] lane_release,
  input logic [1:0] kill
);
  `include "rsy_params.vh"

  logic init_q = 1'b1;

  // tags and the two rings under test
  logic tag_avail;
  logic [5:0] tag_id;
  logic [1:0] ring_free;
  logic [2:0] ring_wrptr[2];
  logic [7:0] ring_alloc[2];
  logic [7:0] ring_landed[2];
  logic [7:0] ring_first[2];
  logic [2:0] ring_rdptr[2];
  logic [1:0] grant;
  logic tag_valid;
  logic tag_ring;

  // router
  logic rready;
  logic free_valid;
  logic [5:0] free_id;
  logic land_valid;
  logic [3:0] land_ring;
  logic [2:0] land_slot;
  logic land_job;
  logic wr_valid;
  logic [2:0] wr_pair;
  logic [1:0] wr_bank;
  logic [5:0] wr_addr;
  logic [511:0] wr_data;
  logic desc_valid;
  logic [1:0] desc_queue;
  logic [255:0] desc_data;
  logic desc_last;
  logic desc_error;
  logic [1:0] fail_set;
  logic count_beat;

  // memory side: lengths, beat counts and live flags of the tags in use
  localparam int USED = 4;

  logic [USED-1:0] live_q = '0;
  logic [2:0] length_q[USED];
  logic [2:0] count_q[USED];
  logic [USED-1:0] ring_of_q;
  logic [2:0] slot_of_q[USED];
  logic [USED-1:0] job_of_q;
  logic [1:0] beat_tag;
  logic [1:0] new_tag;
  logic beat;
  logic spectrum;
  logic last;

  always_ff @(posedge clk) init_q <= 1'b0;

  // reset in the first cycle only
  always_comb assume (rst_n == !init_q);

  assign grant[0] = rst_n && req[0] && tag_avail && ring_free[0];
  assign grant[1] = rst_n && req[1] && !grant[0] && tag_avail && ring_free[1];
  assign tag_valid = |grant;
  assign tag_ring = grant[1];

  rsy_pref_tags u_tags (
    .clk           (clk),
    .rst_n         (rst_n),
    .tag_alloc     (tag_valid),
    .tag_free_valid(free_valid),
    .tag_free_id   (free_id),
    .tag_avail     (tag_avail),
    .tag_id        (tag_id)
  );

  for (genvar ring = 0; ring < 2; ring++) begin : g_ring
    rsy_pref_ring u_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (grant[ring]),
      .alloc_first  (req_first),
      .alloc_landed (1'b0),
      .land_valid   (land_valid && land_ring == 4'(ring)),
      .land_slot    (land_slot),
      .release_valid(lane_release[ring]),
      .ring_free    (ring_free[ring]),
      .ring_wrptr   (ring_wrptr[ring]),
      .ring_alloc   (ring_alloc[ring]),
      .ring_landed  (ring_landed[ring]),
      .ring_first   (ring_first[ring]),
      .ring_rdptr   (ring_rdptr[ring])
    );
  end

  rsy_rtn u_rtn (
    .clk               (clk),
    .rst_n             (rst_n),
    .axi_rvalid        (rvalid),
    .axi_rready        (rready),
    .axi_rid           ({rdesc, rtag}),
    .axi_rdata         (256'd0),
    .axi_rresp         (rresp),
    .axi_rlast         (last),
    .pref_tag_valid    (tag_valid),
    .pref_tag_id       (tag_id),
    .pref_tag_ring     ({3'd0, tag_ring}),
    .pref_tag_slot     (ring_wrptr[tag_ring]),
    .pref_tag_job      (req_job),
    .rtn_tag_free_valid(free_valid),
    .rtn_tag_free_id   (free_id),
    .rtn_land_valid    (land_valid),
    .rtn_land_ring     (land_ring),
    .rtn_land_slot     (land_slot),
    .rtn_land_job      (land_job),
    .rtn_wr_valid      (wr_valid),
    .rtn_wr_pair       (wr_pair),
    .rtn_wr_bank       (wr_bank),
    .rtn_wr_addr       (wr_addr),
    .rtn_wr_data       (wr_data),
    .rtn_desc_valid    (desc_valid),
    .rtn_desc_queue    (desc_queue),
    .rtn_desc_data     (desc_data),
    .rtn_desc_last     (desc_last),
    .rtn_desc_error    (desc_error),
    .sched_slot_kill   (kill),
    .rtn_fail_set      (fail_set),
    .rtn_count_beat    (count_beat)
  );

  // the memory answers only bursts it was asked for, with RLAST on the last beat
  assign beat = rvalid && rready;
  assign spectrum = !rdesc;
  assign last = spectrum ? (count_q[beat_tag] == length_q[beat_tag]) : 1'b1;

  // four tags and two rings are enough for every collision of a tag or a slot
  assign beat_tag = rtag[1:0];
  assign new_tag = tag_id[1:0];

  always_comb begin
    if (tag_valid) assume (tag_id < 6'(USED));
    if (rvalid && spectrum) assume (rtag < 6'(USED) && live_q[beat_tag]);
    if (lane_release[0]) assume (ring_landed[0][ring_rdptr[0]]);
    if (lane_release[1]) assume (ring_landed[1][ring_rdptr[1]]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      if (beat && spectrum) begin
        count_q[beat_tag] <= count_q[beat_tag] + 1'b1;
        if (last) live_q[beat_tag] <= 1'b0;
      end
      if (tag_valid) begin
        live_q[new_tag] <= 1'b1;
        length_q[new_tag] <= req_len;
        count_q[new_tag] <= '0;
        ring_of_q[new_tag] <= tag_ring;
        slot_of_q[new_tag] <= ring_wrptr[tag_ring];
        job_of_q[new_tag] <= req_job;
      end
    end
  end

  // where each accepted beat must go, one stage for the router's input register and one
  // for its outputs
  logic held_beat_q = 1'b0;
  logic held_good_q = 1'b0;
  logic held_last_q = 1'b0;
  logic held_ring_q;
  logic [2:0] held_slot_q;
  logic [2:0] held_index_q;
  logic held_job_q;
  logic [1:0] held_tag_q;
  logic expect_beat_q = 1'b0;
  logic expect_write_q = 1'b0;
  logic expect_last_q = 1'b0;
  logic expect_ring_q;
  logic [2:0] expect_slot_q;
  logic [2:0] expect_index_q;

  always_ff @(posedge clk) begin
    held_beat_q <= rst_n && beat && spectrum;
    held_good_q <= !rresp[1];
    held_last_q <= rst_n && beat && spectrum && last;
    held_ring_q <= ring_of_q[beat_tag];
    held_slot_q <= slot_of_q[beat_tag];
    held_index_q <= count_q[beat_tag];
    held_job_q <= job_of_q[beat_tag];
    held_tag_q <= beat_tag;
    expect_beat_q <= rst_n && held_beat_q;
    expect_write_q <= rst_n && held_beat_q && held_good_q && !kill[held_job_q];
    expect_last_q <= rst_n && held_last_q;
    expect_ring_q <= held_ring_q;
    expect_slot_q <= held_slot_q;
    expect_index_q <= held_index_q;
  end

  logic write_ring;
  logic [2:0] write_slot;
  assign write_ring = wr_pair[0];
  assign write_slot = wr_addr[4:2];

  always_comb begin
    if (!init_q && rst_n) begin
      // a tag is never handed out while its burst is open
      if (tag_valid) assert (!live_q[new_tag]);

      // slots are allocated only when free
      if (grant[0]) assert (!ring_alloc[0][ring_wrptr[0]]);
      if (grant[1]) assert (!ring_alloc[1][ring_wrptr[1]]);
      assert ((ring_landed[0] & ~ring_alloc[0]) == 8'd0);
      assert ((ring_landed[1] & ~ring_alloc[1]) == 8'd0);

      // every beat is written once, at its own place in its own slot, while the slot is open
      assert (wr_valid == expect_write_q);
      if (wr_valid) begin
        assert (wr_pair[2:1] == 2'd0 && !wr_addr[5]);
        assert (write_ring == expect_ring_q);
        assert (write_slot == expect_slot_q);
        assert ({wr_addr[1:0], wr_bank[1]} == expect_index_q);
        assert (wr_bank == (expect_index_q[0] ? 2'b10 : 2'b01));
        assert (ring_alloc[write_ring][write_slot] && !ring_landed[write_ring][write_slot]);
      end

      // a slot lands exactly once, on the last beat of its burst
      assert (land_valid == expect_last_q);
      assert (free_valid == expect_last_q);
      if (land_valid) begin
        assert (land_ring[3:1] == 3'd0);
        assert (land_ring[0] == expect_ring_q && land_slot == expect_slot_q);
        assert (ring_alloc[land_ring[0]][land_slot] && !ring_landed[land_ring[0]][land_slot]);
      end
    end
  end

  // reachability of the cases the proof is about
  logic [USED-1:0] used_q = '0;

  always_ff @(posedge clk) begin
    if (tag_valid) used_q[new_tag] <= 1'b1;
  end

  always_comb begin
    if (!init_q && rst_n) begin
      cover (tag_valid && used_q[new_tag]);
      cover (!ring_free[0]);
      cover (grant[0] && g_ring[0].u_ring.wrptr_q == 4'd8);
      cover (expect_beat_q && !expect_write_q && !land_valid);
      cover (land_valid && live_q != '0);
      cover (wr_valid && expect_index_q == 3'd7);
    end
  end

  // invariants that make the proof inductive
  always_comb begin
    if (!init_q && rst_n) begin
      for (int tag = 0; tag < USED; tag++) begin
        automatic logic held = held_beat_q && held_tag_q == 2'(tag);
        assert (u_rtn.tag_live_q[tag] == (live_q[tag] || (held && held_last_q)));
        assert (u_tags.busy_q[tag] == (live_q[tag] || (held && held_last_q) ||
                                       (free_valid && free_id == 6'(tag))));
        if (live_q[tag]) begin
          assert (u_rtn.tag_ring_q[tag] == {3'd0, ring_of_q[tag]});
          assert (u_rtn.tag_slot_q[tag] == slot_of_q[tag]);
          assert (u_rtn.tag_job_q[tag] == job_of_q[tag]);
          assert (3'(u_rtn.tag_beat_q[tag] + held) == count_q[tag]);
          assert (count_q[tag] <= length_q[tag]);
          assert (ring_alloc[ring_of_q[tag]][slot_of_q[tag]]);
          assert (!ring_landed[ring_of_q[tag]][slot_of_q[tag]]);
          if (held) begin
            assert (held_ring_q == ring_of_q[tag] && held_slot_q == slot_of_q[tag]);
            assert (3'(held_index_q + 1'b1) == count_q[tag]);
          end
          if (held_last_q) begin
            assert (ring_of_q[tag] != held_ring_q || slot_of_q[tag] != held_slot_q);
          end
          if (expect_last_q) begin
            assert (ring_of_q[tag] != expect_ring_q || slot_of_q[tag] != expect_slot_q);
          end
          for (int other = 0; other < USED; other++) begin
            if (other != tag && live_q[other]) begin
              assert (ring_of_q[tag] != ring_of_q[other] || slot_of_q[tag] != slot_of_q[other]);
            end
          end
        end
      end
      if (held_beat_q) begin
        assert (live_q[held_tag_q] || held_last_q);
        assert (u_rtn.tag_ring_q[held_tag_q] == {3'd0, held_ring_q});
        assert (u_rtn.tag_slot_q[held_tag_q] == held_slot_q);
        assert (u_rtn.tag_job_q[held_tag_q] == held_job_q);
        assert (u_rtn.tag_beat_q[held_tag_q] == held_index_q);
        assert (u_rtn.beat_q && u_rtn.rid_q == {4'd0, held_tag_q} && u_rtn.rlast_q == held_last_q);
        assert (u_rtn.rresp_q[1] == !held_good_q);
        assert (ring_alloc[held_ring_q][held_slot_q] && !ring_landed[held_ring_q][held_slot_q]);
        if (held_last_q && expect_last_q) begin
          assert (held_ring_q != expect_ring_q || held_slot_q != expect_slot_q);
        end
      end else begin
        assert (!(u_rtn.beat_q && !u_rtn.rid_q[6]));
      end
      for (int tag = USED; tag < 64; tag++) begin
        assert (!u_rtn.tag_live_q[tag]);
        assert (!u_tags.busy_q[tag]);
      end
      if (free_valid) assert (free_id < 6'(USED) && !live_q[free_id[1:0]]);
      if (tag_avail) assert (!u_tags.busy_q[tag_id]);
      for (int ring = 0; ring < 2; ring++) begin
        for (int slot = 0; slot < 8; slot++) begin
          assert (ring_alloc[ring][slot] ==
                  (3'(slot - ring_rdptr[ring]) < 4'(ring_wrptr_full(ring) - ring_rdptr_full(ring))));
        end
        assert (4'(ring_wrptr_full(ring) - ring_rdptr_full(ring)) <= 4'd8);
      end
    end
  end

  function automatic logic [3:0] ring_wrptr_full(int ring);
    return ring ? g_ring[1].u_ring.wrptr_q : g_ring[0].u_ring.wrptr_q;
  endfunction

  function automatic logic [3:0] ring_rdptr_full(int ring);
    return ring ? g_ring[1].u_ring.rdptr_q : g_ring[0].u_ring.rdptr_q;
  endfunction

endmodule

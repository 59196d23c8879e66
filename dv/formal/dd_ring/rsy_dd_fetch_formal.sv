module rsy_dd_fetch_formal (
  input logic clk,
  input logic arready,
  input logic job_start,
  input logic job_active,
  input logic job_invalid,
  input logic job_stop,
  input logic job_next_table,
  input logic job_next_discard,
  input logic job_next_wait,
  input logic desc_req,
  input logic [39:0] desc_addr,
  input logic tag_free,
  input logic [4:0] tag_free_id,
  input logic [7:0] slot_free,
  input logic [88:0] walk_free,
  input logic [178:0] table_free
);
  localparam int R = 8;
  localparam int TAGS = 32;
  localparam int BEATS = 16;
  localparam int DEPTH = 4;

  logic init_q = 1'b1;
  logic rst_n;

  logic arvalid;
  logic [6:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic desc_ack;
  logic tag_valid;
  logic [4:0] tag_id;
  logic [2:0] tag_ring;
  logic [2:0] tag_slot;
  logic [3:0] tag_word;
  logic [7:0] stream_valid;
  logic [31:0] stream_word;
  logic [39:0] stream_lane;
  logic range;
  logic table_error;
  logic rows_idle;
  logic idle;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  rsy_dd_fetch u_fetch (
    .clk                (clk),
    .rst_n              (rst_n),
    .axi_arvalid        (arvalid),
    .axi_arready        (arready),
    .axi_arid           (arid),
    .axi_araddr         (araddr),
    .axi_arlen          (arlen),
    .axi_arsize         (arsize),
    .axi_arburst        (arburst),
    .job_start          (job_start),
    .job_active         (job_active),
    .job_invalid        (job_invalid),
    .job_stop           (job_stop),
    .job_in_base        (40'd0),
    .job_table_base     (40'd0),
    .job_in_pitch       (32'd0),
    .job_len            (25'd0),
    .job_tout           (25'd0),
    .job_c              (4'd0),
    .job_s              (4'd0),
    .job_k              (3'd0),
    .job_narrow         (1'b0),
    .job_table          (1'b0),
    .job_next_table     (job_next_table),
    .job_next_table_base(40'd0),
    .job_next_c         (4'd0),
    .job_next_discard   (job_next_discard),
    .job_next_wait      (job_next_wait),
    .job_desc_req       (desc_req),
    .job_desc_addr_req  (desc_addr),
    .rtn_tag_free       (tag_free),
    .rtn_tag_free_id    (tag_free_id),
    .rtn_table_valid    (1'b0),
    .rtn_table_data     (256'd0),
    .rtn_table_resp     (2'b00),
    .rtn_table_last     (1'b0),
    .tree_slot_free     (slot_free),
    .fetch_desc_ack     (desc_ack),
    .fetch_tag_valid    (tag_valid),
    .fetch_tag_id       (tag_id),
    .fetch_tag_ring     (tag_ring),
    .fetch_tag_slot     (tag_slot),
    .fetch_tag_word     (tag_word),
    .fetch_stream_valid (stream_valid),
    .fetch_stream_word  (stream_word),
    .fetch_stream_lane  (stream_lane),
    .fetch_range        (range),
    .fetch_table_error  (table_error),
    .fetch_rows_idle    (rows_idle),
    .fetch_idle         (idle)
  );

  // walker and table reader outputs, constrained below
  assign u_fetch.u_walk.any_out = walk_free;
  assign u_fetch.u_table.any_out = table_free;

  // the walker writes each reserved row four cycles after its reservation
  logic [R-1:0] reserve_q[DEPTH];
  logic active_q = 1'b0;
  logic stop_q = 1'b0;

  always_ff @(posedge clk) begin
    active_q <= job_active;
    stop_q <= job_stop;
    for (int stage = 0; stage < DEPTH; stage++) begin
      if (!rst_n || job_start) reserve_q[stage] <= '0;
      else reserve_q[stage] <= (stage == 0) ? u_fetch.walk_reserve : reserve_q[stage-1];
    end
  end

  // bursts accepted and not yet returned, and the tag held in the AR register
  logic [TAGS-1:0] open_q = '0;
  logic ar_row;
  logic [TAGS-1:0] in_use;

  assign ar_row = arvalid && u_fetch.u_ar.row_q;
  assign in_use = open_q | ((ar_row ? 32'd1 : 32'd0) << arid[4:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      if (tag_free) open_q[tag_free_id] <= 1'b0;
      if (tag_valid) open_q[tag_id] <= 1'b1;
    end
  end

  // slots of each ring: the oldest owned slot, how many are owned and how many of those
  // have their AR accepted
  logic [2:0] oldest_q[R];
  logic [3:0] owned_q[R];
  logic [3:0] issued_q[R];
  logic flushed_q = 1'b0;
  logic run;

  assign run = u_fetch.job_run;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      for (int ring = 0; ring < R; ring++) begin
        oldest_q[ring] <= '0;
        owned_q[ring] <= '0;
        issued_q[ring] <= '0;
      end
    end else begin
      for (int ring = 0; ring < R; ring++) begin
        logic grant;
        logic accept;
        grant = u_fetch.gen_grant[ring];
        accept = tag_valid && tag_ring == 3'(ring);
        if (slot_free[ring]) oldest_q[ring] <= oldest_q[ring] + 3'd1;
        owned_q[ring] <= owned_q[ring] + 4'(grant) - 4'(slot_free[ring]);
        issued_q[ring] <= issued_q[ring] + 4'(accept) - 4'(slot_free[ring]);
      end
    end
    if (!rst_n || job_start) flushed_q <= 1'b0;
    else if (!run) flushed_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == !init_q);

    // job control: a job starts with no row burst in flight, becomes active only at its
    // start, and holds a stop until the next start
    if (job_start) assume (rows_idle);
    if (job_active && !active_q) assume (job_start);
    if (stop_q && !job_stop) assume (job_start);

    // descriptor addresses are 64-byte aligned
    assume (desc_addr[5:0] == 6'd0);

    // return unit: a tag is freed once, after its AR was accepted
    if (tag_free) assume (open_q[tag_free_id]);

    // network: a slot is freed in order, only after its burst's AR was accepted
    for (int ring = 0; ring < R; ring++) begin
      if (slot_free[ring]) assume (issued_q[ring] != 4'd0);
    end

    // walker: one row a cycle, into a generator with room, each with a beat to read
    assume ((u_fetch.walk_reserve & (u_fetch.walk_reserve - 8'd1)) == 8'd0);
    assume ((u_fetch.walk_reserve & ~u_fetch.gen_room) == 8'd0);
    if (job_start) assume (u_fetch.walk_reserve == 8'd0);
    assume (u_fetch.walk_write == reserve_q[DEPTH-1]);
    if (u_fetch.walk_write != 8'd0) assume (u_fetch.walk_beats != 22'd0);

    // table reader: each request inside its 512-byte block
    if (u_fetch.tab_req_valid) begin
      assume (u_fetch.tab_req_len != 5'd0 && u_fetch.tab_req_addr[4:0] == 5'd0);
      assume (6'(u_fetch.tab_req_addr[8:5]) + 6'(u_fetch.tab_req_len) <= 6'(BEATS));
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      // no read burst leaves its 512-byte block
      if (arvalid) assert (9'(araddr[8:5]) + 9'(arlen) < 9'(BEATS));

      // a slot is given only while free, in ring order, and only to a requesting generator
      for (int ring = 0; ring < R; ring++) begin
        if (u_fetch.gen_grant[ring]) begin
          assert (u_fetch.gen_req[ring]);
          assert (owned_q[ring] < 4'd8);
          assert (u_fetch.gen_slot[ring*3+:3] == oldest_q[ring] + owned_q[ring][2:0]);
        end
      end

      // an accepted row AR fills the oldest owned slot of its ring not yet issued
      if (tag_valid) begin
        assert (issued_q[tag_ring] < owned_q[tag_ring]);
        assert (tag_slot == oldest_q[tag_ring] + issued_q[tag_ring][2:0]);
      end
    end
  end

  // induction helpers: generators against the slot counts
  logic [2:0] pending[R];

  always_comb begin
    for (int ring = 0; ring < R; ring++) begin
      pending[ring] = '0;
      for (int stage = 0; stage < DEPTH; stage++) begin
        pending[ring] = pending[ring] + 3'(reserve_q[stage][ring]);
      end
    end
  end

  for (genvar ring = 0; ring < R; ring++) begin : g_ring
    logic [3:0] free;
    logic [2:0] slot;
    logic active;
    logic [34:0] beat;
    logic [21:0] left;
    logic [1:0] wr_ptr;
    logic [1:0] rd_ptr;
    logic [1:0] reserved;
    logic [1:0] queued;

    assign free = u_fetch.g_gen[ring].u_gen.free_q;
    assign slot = u_fetch.g_gen[ring].u_gen.slot_q;
    assign active = u_fetch.g_gen[ring].u_gen.active_q;
    assign beat = u_fetch.g_gen[ring].u_gen.beat_q;
    assign left = u_fetch.g_gen[ring].u_gen.left_q;
    assign wr_ptr = u_fetch.g_gen[ring].u_gen.wr_ptr_q;
    assign rd_ptr = u_fetch.g_gen[ring].u_gen.rd_ptr_q;
    assign reserved = u_fetch.g_gen[ring].u_gen.reserved_q;
    assign queued = wr_ptr - rd_ptr;

    always_comb begin
      if (rst_n) begin
        assert (free == 4'd8 - owned_q[ring]);
        assert (slot == oldest_q[ring] + owned_q[ring][2:0]);
        assert (issued_q[ring] <= owned_q[ring] && owned_q[ring] <= 4'd8);
        if (active) assert (left != 22'd0);
        assert (3'(reserved) == 3'(queued) + pending[ring] && reserved <= 2'd2);
        for (int entry = 0; entry < 2; entry++) begin
          if (2'(entry) < queued) begin
            assert (u_fetch.g_gen[ring].u_gen.queue_q[rd_ptr[0]^entry[0]][26:5] != 22'd0);
          end
        end
      end
    end
  end

  // induction helpers: bursts granted and not yet accepted sit in the AR register or the
  // fill arbiter's queue, oldest first, on consecutive slots of their ring
  logic [2:0] flight_ring[3];
  logic [2:0] flight_slot[3];
  logic [3:0] flight_word[3];
  logic [4:0] flight_len[3];
  logic [2:0] flight_valid;

  always_comb begin
    logic [51:0] entry;
    flight_valid[0] = ar_row;
    flight_ring[0] = u_fetch.u_ar.ring_q;
    flight_slot[0] = u_fetch.u_ar.slot_q;
    flight_word[0] = araddr[8:5];
    flight_len[0] = 5'(arlen) + 5'd1;
    for (int index = 0; index < 2; index++) begin
      entry = u_fetch.u_arb.queue_q[u_fetch.u_arb.rd_ptr_q ^ index[0]];
      flight_valid[index+1] = 2'(index) < u_fetch.u_arb.count_q;
      flight_ring[index+1] = entry[51:49];
      flight_word[index+1] = entry[17:14];
      flight_len[index+1] = entry[13:9];
      flight_slot[index+1] = entry[8:6];
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (u_fetch.u_arb.count_q <= 2'd2);
      for (int stage = 0; stage < DEPTH; stage++) begin
        assert ((reserve_q[stage] & (reserve_q[stage] - 8'd1)) == 8'd0);
      end
      assert (u_fetch.u_arb.wr_ptr_q == (u_fetch.u_arb.rd_ptr_q ^ u_fetch.u_arb.count_q[0]));
      if (flushed_q) assert (u_fetch.u_arb.count_q == 2'd0 && !u_fetch.u_arb.win_valid);
      if (flushed_q && !job_start) assert (!run);
      if (u_fetch.u_arb.win_valid) begin
        assert (u_fetch.u_arb.win_onehot == (8'd1 << u_fetch.u_arb.win_ring));
        if (run) assert (u_fetch.gen_req[u_fetch.u_arb.win_ring]);
      end
      for (int index = 1; index < 3; index++) begin
        if (flight_valid[index]) begin
          assert (flight_len[index] != 5'd0);
          assert (6'(flight_word[index]) + 6'(flight_len[index]) <= 6'(BEATS));
        end
      end
      for (int ring = 0; ring < R; ring++) begin
        logic [3:0] count;
        count = '0;
        for (int index = 0; index < 3; index++) begin
          if (flight_valid[index] && flight_ring[index] == 3'(ring)) begin
            assert (flight_slot[index] == oldest_q[ring] + issued_q[ring][2:0] + count[2:0]);
            count = count + 4'd1;
          end
        end
        if (flushed_q) assert (issued_q[ring] + count <= owned_q[ring]);
        else assert (issued_q[ring] + count == owned_q[ring]);
      end
    end
  end

  // return unit and fill arbiter: a tag is given to one burst at a time, the free list
  // holding every tag not in use
  logic [5:0] used_count;

  always_comb begin
    used_count = '0;
    for (int tag = 0; tag < TAGS; tag++) used_count = used_count + 6'(in_use[tag]);
  end

  always_comb begin
    if (rst_n) begin
      assume (u_fetch.u_tags.count_q == 6'(TAGS) - used_count);
      assume (u_fetch.u_tags.tail_q == u_fetch.u_tags.head_q + u_fetch.u_tags.count_q[4:0]);
      if (ar_row) assume (!open_q[arid[4:0]] && arid[6:5] == 2'b00);
    end
  end

  // reachability: a row burst cut at its block's end after another slot of its ring was given
  always_comb begin
    if (rst_n) begin
      cover (arvalid && arid < 7'd32 && owned_q[u_fetch.u_ar.ring_q] == 4'd2 &&
             araddr[8:5] == 4'd6 && arlen == 8'd9);
    end
  end
endmodule

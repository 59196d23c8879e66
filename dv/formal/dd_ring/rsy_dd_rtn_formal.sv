module rsy_dd_rtn_formal (
  input logic clk,
  input logic rvalid,
  input logic [6:0] rid,
  input logic [255:0] rdata,
  input logic [1:0] rresp,
  input logic job_start,
  input logic job_stop,
  input logic tag_valid,
  input logic [4:0] tag_id,
  input logic [2:0] tag_ring,
  input logic [2:0] tag_slot,
  input logic [3:0] tag_word,
  input logic [4:0] tag_len,
  input logic [7:0] ring_read,
  input logic [55:0] ring_addr,
  input logic [4:0] watch
);
  localparam int R = 8;
  localparam int TAGS = 32;
  localparam int BEATS = 16;

  logic init_q = 1'b1;
  logic rst_n;

  logic rready;
  logic free_valid;
  logic [4:0] free_id;
  logic row_error;
  logic desc_valid;
  logic [255:0] desc_data;
  logic [1:0] desc_resp;
  logic desc_last;
  logic table_valid;
  logic [255:0] table_data;
  logic [1:0] table_resp;
  logic table_last;
  logic fill_valid;
  logic [2:0] fill_ring;
  logic [2:0] fill_slot;
  logic [7:0] ring_grant;
  logic [2047:0] ring_data;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // memory side: each open burst returns its beats in order, RLAST on the last
  logic [TAGS-1:0] live_q = '0;
  logic [TAGS-1:0] open_q = '0;
  logic [4:0] left_q[TAGS];
  logic beat;
  logic row;
  logic [4:0] tag;
  logic last;
  logic error;

  assign beat = rvalid && rready;
  assign row = !rid[6];
  assign tag = rid[4:0];
  assign last = row ? (left_q[tag] == 5'd1) : 1'b1;
  assign error = rresp[1];

  rsy_dd_rtn u_rtn (
    .clk            (clk),
    .rst_n          (rst_n),
    .axi_rvalid     (rvalid),
    .axi_rready     (rready),
    .axi_rid        (rid),
    .axi_rdata      (rdata),
    .axi_rresp      (rresp),
    .axi_rlast      (last),
    .job_start      (job_start),
    .job_stop       (job_stop),
    .fetch_tag_valid(tag_valid),
    .fetch_tag_id   (tag_id),
    .fetch_tag_ring (tag_ring),
    .fetch_tag_slot (tag_slot),
    .fetch_tag_word (tag_word),
    .tree_ring_read (ring_read),
    .tree_ring_addr (ring_addr),
    .rtn_tag_free   (free_valid),
    .rtn_tag_free_id(free_id),
    .rtn_row_error  (row_error),
    .rtn_desc_valid (desc_valid),
    .rtn_desc_data  (desc_data),
    .rtn_desc_resp  (desc_resp),
    .rtn_desc_last  (desc_last),
    .rtn_table_valid(table_valid),
    .rtn_table_data (table_data),
    .rtn_table_resp (table_resp),
    .rtn_table_last (table_last),
    .rtn_fill_valid (fill_valid),
    .rtn_fill_ring  (fill_ring),
    .rtn_fill_slot  (fill_slot),
    .rtn_ring_grant (ring_grant),
    .rtn_ring_data  (ring_data)
  );

  // environment
  logic stop_q = 1'b0;
  logic [4:0] watch_q;

  always_ff @(posedge clk) begin
    stop_q <= job_stop;
    watch_q <= watch;
  end

  always_comb begin
    // reset in the first cycle only
    assume (rst_n == !init_q);
    if (!init_q) assume (watch == watch_q);

    // fetch: a free tag, a burst inside its block
    if (tag_valid) begin
      assume (!open_q[tag_id]);
      assume (tag_len != 5'd0 && 6'(tag_word) + 6'(tag_len) <= 6'(BEATS));
    end

    // memory: only ids it was asked for, row beats only of open bursts
    if (rvalid) begin
      assume (rid == 7'd64 || rid == 7'd65 || (rid < 7'(TAGS) && live_q[tag]));
    end

    // job control: a job starts with no row burst open, and a stop is held until the next start
    if (job_start) assume (open_q == '0 && !tag_valid);
    if (stop_q && !job_stop) assume (job_start);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
      open_q <= '0;
    end else begin
      if (beat && row) begin
        left_q[tag] <= left_q[tag] - 5'd1;
        if (last) live_q[tag] <= 1'b0;
      end
      if (free_valid) open_q[free_id] <= 1'b0;
      if (tag_valid) begin
        live_q[tag_id] <= 1'b1;
        open_q[tag_id] <= 1'b1;
        left_q[tag_id] <= tag_len;
      end
    end
  end

  // every row beat through the two stages of the unit
  logic s1_row_q = 1'b0;
  logic [4:0] s1_tag_q;
  logic s1_last_q;
  logic s2_row_q = 1'b0;
  logic [4:0] s2_tag_q;
  logic s2_last_q;

  always_ff @(posedge clk) begin
    s1_row_q <= rst_n && beat && row;
    s1_tag_q <= tag;
    s1_last_q <= last;
    s2_row_q <= s1_row_q;
    s2_tag_q <= s1_tag_q;
    s2_last_q <= s1_last_q;
  end

  // the watched burst: its ring, slot, next word, and errors seen at the port and at the
  // unit's first stage
  logic w_open_q = 1'b0;
  logic [2:0] w_ring_q;
  logic [2:0] w_slot_q;
  logic [4:0] w_word_q;
  logic w_err1_q;
  logic w_stop1_q;
  logic w_beat;

  assign w_beat = beat && row && tag == watch;

  // the watched beat at each stage: error of the burst so far, place, data
  logic s1_w_q = 1'b0;
  logic s1_err_q;
  logic s1_error_q;
  logic [4:0] s1_word_q;
  logic [255:0] s1_data_q;
  logic s2_w_q = 1'b0;
  logic s2_err_q;
  logic [4:0] s2_word_q;
  logic [255:0] s2_data_q;
  logic w_err_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_open_q <= 1'b0;
    end else begin
      if (w_beat) begin
        w_word_q <= w_word_q + 5'd1;
        if (error) w_err_q <= 1'b1;
        if (last) w_open_q <= 1'b0;
      end
      if (s1_w_q) begin
        if (s1_error_q) w_err1_q <= 1'b1;
        if (job_stop) w_stop1_q <= 1'b1;
      end
      if (tag_valid && tag_id == watch) begin
        w_open_q <= 1'b1;
        w_ring_q <= tag_ring;
        w_slot_q <= tag_slot;
        w_word_q <= {1'b0, tag_word};
        w_err_q <= 1'b0;
        w_err1_q <= 1'b0;
        w_stop1_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    s1_w_q <= rst_n && w_beat;
    s1_err_q <= w_err_q || error;
    s1_error_q <= error;
    s1_word_q <= w_word_q;
    s1_data_q <= rdata;
    s2_w_q <= s1_w_q;
    s2_err_q <= s1_err_q;
    s2_word_q <= s1_word_q;
    s2_data_q <= s1_data_q;
  end

  // ring writes seen at the RAM pins: two macros in depth per ring
  logic [R-1:0] ram_write;
  logic [6:0] ram_word[R];
  logic [255:0] ram_data[R];

  for (genvar ring = 0; ring < R; ring++) begin : g_pins
    logic lower;
    logic upper;

    assign lower = u_rtn.g_ring[ring].u_ring.g_deep.g_bank[0].g_column[0].u_ram.en &&
        u_rtn.g_ring[ring].u_ring.g_deep.g_bank[0].g_column[0].u_ram.we;
    assign upper = u_rtn.g_ring[ring].u_ring.g_deep.g_bank[1].g_column[0].u_ram.en &&
        u_rtn.g_ring[ring].u_ring.g_deep.g_bank[1].g_column[0].u_ram.we;
    assign ram_write[ring] = lower || upper;
    assign ram_word[ring] = upper ?
        {1'b1, u_rtn.g_ring[ring].u_ring.g_deep.g_bank[1].g_column[0].u_ram.addr} :
        {1'b0, u_rtn.g_ring[ring].u_ring.g_deep.g_bank[0].g_column[0].u_ram.addr};
    assign ram_data[ring] = upper ?
        u_rtn.g_ring[ring].u_ring.g_deep.g_bank[1].g_column[0].u_ram.wdata :
        u_rtn.g_ring[ring].u_ring.g_deep.g_bank[0].g_column[0].u_ram.wdata;

    always_comb begin
      if (rst_n) begin
        // never both macros of a ring
        assert (!(lower && upper));
      end
    end
  end

  logic s2_drop;
  logic [6:0] s2_place;

  assign s2_drop = s2_err_q || job_stop;
  assign s2_place = {w_slot_q, s2_word_q[3:0]};

  always_comb begin
    if (rst_n) begin
      // a write only for a row beat two cycles earlier
      if (ram_write != '0) assert (s2_row_q);
      assert ((ram_write & (ram_write - 8'd1)) == 8'd0);

      // the watched beat lands once, in its ring at its word with its data, unless dropped
      // for an error of its burst or a stop
      if (s2_w_q) begin
        assert (s2_word_q < 5'(BEATS));
        assert (ram_write == (s2_drop ? 8'd0 : (8'd1 << w_ring_q)));
        if (!s2_drop) begin
          assert (ram_word[w_ring_q] == s2_place);
          assert (ram_data[w_ring_q] == s2_data_q);
        end
      end

      // the fill notice follows the last beat of a burst written whole
      if (fill_valid) assert (s2_row_q && s2_last_q);
      if (s2_w_q && s2_last_q) begin
        assert (fill_valid == !s2_drop);
        if (fill_valid) assert (fill_ring == w_ring_q && fill_slot == w_slot_q);
      end

      // the tag is freed two cycles after the last beat
      assert (free_valid == (s2_row_q && s2_last_q));
      if (free_valid) assert (free_id == s2_tag_q);
    end
  end

  // induction helpers
  always_comb begin
    if (rst_n) begin
      assert (u_rtn.beat_row_q == s1_row_q);
      if (s1_row_q) assert (u_rtn.beat_tag_q == s1_tag_q && u_rtn.beat_last_q == s1_last_q);
      if (u_rtn.write_q != '0 || u_rtn.fill_q || u_rtn.free_q) assert (s2_row_q);
      if (u_rtn.free_q) assert (u_rtn.free_id_q == s2_tag_q && s2_last_q);
      if (u_rtn.fill_q) assert (s2_last_q);
      assert (s1_w_q == (s1_row_q && s1_tag_q == watch));
      assert (s2_w_q == (s2_row_q && s2_tag_q == watch));
      for (int entry = 0; entry < TAGS; entry++) begin
        if (live_q[entry]) assert (open_q[entry] && left_q[entry] != 5'd0);
        if (open_q[entry] && !live_q[entry]) begin
          assert ((s1_row_q && s1_last_q && s1_tag_q == 5'(entry)) ||
                  (s2_row_q && s2_last_q && s2_tag_q == 5'(entry)));
        end
        if (!open_q[entry]) begin
          assert (!(s1_row_q && s1_tag_q == 5'(entry)) && !(s2_row_q && s2_tag_q == 5'(entry)));
        end
      end
      if (s1_row_q && s1_last_q) assert (!live_q[s1_tag_q]);
      if (s2_row_q && s2_last_q) assert (!live_q[s2_tag_q]);

      // the watched entry against its shadow
      assert (w_open_q == live_q[watch]);
      if (open_q[watch]) begin
        assert (u_rtn.tag_ring_q[watch] == w_ring_q);
        assert (u_rtn.tag_slot_q[watch] == w_slot_q);
        assert (u_rtn.tag_word_q[watch] + 4'(s1_w_q) == w_word_q[3:0]);
        assert (u_rtn.tag_clean_q[watch] == !(w_err1_q || w_stop1_q));
        assert (u_rtn.tag_failed_q[watch] == w_err1_q);
        assert (6'(w_word_q) + 6'(left_q[watch]) <= 6'(BEATS) || !live_q[watch]);
        assert (w_err_q == (w_err1_q || (s1_w_q && s1_error_q)));
        assert (w_word_q <= 5'(BEATS));
        if (w_stop1_q) assert (job_stop);
        if (s1_w_q) assert (s1_err_q == (w_err1_q || s1_error_q) && s1_word_q + 5'd1 == w_word_q);
        if (s2_w_q && !s1_w_q) assert (s2_word_q + 5'd1 == w_word_q);
        if (s2_w_q && s1_w_q) assert (s2_word_q + 5'd1 == s1_word_q && !(s2_last_q));
        if (s2_w_q && s1_w_q) assert (s1_err_q == (s2_err_q || s1_error_q));
        if (s2_w_q && !s1_w_q) assert (s2_err_q == w_err1_q);
        if (s1_w_q) begin
          assert (u_rtn.beat_resp_q[1] == s1_error_q && u_rtn.beat_data_q == s1_data_q);
        end
        if (s2_w_q) begin
          assert ((u_rtn.write_q != '0) == (!s2_err_q && !stop_q) && u_rtn.data_q == s2_data_q);
          if (u_rtn.write_q != '0) begin
            assert (u_rtn.write_q == (8'd1 << w_ring_q) && u_rtn.write_addr_q == s2_place);
          end
          assert (u_rtn.fill_q == (s2_last_q && !s2_err_q && !stop_q));
          assert (u_rtn.fill_ring_q == w_ring_q && u_rtn.fill_slot_q == w_slot_q);
        end
      end else begin
        assert (!s1_w_q && !s2_w_q);
      end
    end
  end

  // reachability: a three-beat burst filled, a burst cut by a stop after a written beat,
  // beats of two bursts back to back
  logic [3:0] w_base_q;
  logic w_wrote_q;

  always_ff @(posedge clk) begin
    if (tag_valid && tag_id == watch) begin
      w_base_q <= tag_word;
      w_wrote_q <= 1'b0;
    end else if (s2_w_q && ram_write != '0) begin
      w_wrote_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (s2_w_q && fill_valid && w_base_q == 4'd13 && s2_word_q == 5'd15);
      cover (s2_w_q && job_stop && !s2_err_q && w_wrote_q);
      cover (s2_row_q && s1_row_q && s1_tag_q != s2_tag_q && ram_write != '0 && u_rtn.write_q != '0);
    end
  end
endmodule

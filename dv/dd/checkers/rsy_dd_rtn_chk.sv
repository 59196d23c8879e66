module rsy_dd_rtn_chk #(
  parameter int R = 16,
  parameter int DW = 512,
  parameter int TAGS = 64,
  parameter int TW = 6,
  parameter int RW = 4,
  parameter int SW = 3,
  parameter int BW = 3,
  parameter int AW = 6,
  parameter int BB = 8,
  parameter bit DEEP = 1'b0
) (
  input logic clk,
  input logic rst_n,
  input logic axi_rvalid,
  input logic axi_rready,
  input logic [6:0] axi_rid,
  input logic [1:0] axi_rresp,
  input logic axi_rlast,
  input logic job_stop,
  input logic fetch_tag_valid,
  input logic [TW-1:0] fetch_tag_id,
  input logic [RW-1:0] fetch_tag_ring,
  input logic [SW-1:0] fetch_tag_slot,
  input logic [BW-1:0] fetch_tag_word,
  input logic [R-1:0] tree_ring_read,
  input logic [R*AW-1:0] tree_ring_addr,
  input logic rtn_tag_free,
  input logic [TW-1:0] rtn_tag_free_id,
  input logic rtn_row_error,
  input logic rtn_desc_valid,
  input logic rtn_table_valid,
  input logic rtn_fill_valid,
  input logic [RW-1:0] rtn_fill_ring,
  input logic [SW-1:0] rtn_fill_slot,
  input logic [R-1:0] rtn_ring_grant,
  input logic [R*DW-1:0] rtn_ring_data,
  input logic [DW-1:0] axi_rdata,
  input logic job_start,
  input logic [R-1:0] write_q,
  input logic [AW-1:0] write_addr_q,
  input logic [DW-1:0] data_q
);
  logic beat;
  logic row;
  logic [TW-1:0] tag;
  logic [TAGS-1:0] live_q;
  logic [TAGS-1:0] clean_q;
  logic [TAGS-1:0] failed_q;
  logic [BW:0] pos_q[TAGS];
  logic [RW-1:0] ring_q[TAGS];
  logic [SW-1:0] slot_q[TAGS];
  logic [TAGS-1:0] fill_ok;
  logic first_error;

  assign beat = axi_rvalid && axi_rready;
  assign row = !axi_rid[6];
  assign tag = axi_rid[TW-1:0];
  assign first_error = beat && row && axi_rresp[1] && !failed_q[tag];

  // shadow of the tag table, with job_stop taken when the beat is on the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q   <= '0;
      clean_q  <= '0;
      failed_q <= '0;
      for (int entry = 0; entry < TAGS; entry++) begin
        pos_q[entry]  <= '0;
        ring_q[entry] <= '0;
        slot_q[entry] <= '0;
      end
    end else begin
      if (beat && row) begin
        pos_q[tag] <= pos_q[tag] + 1'b1;
        if (axi_rresp[1] || job_stop || failed_q[tag]) clean_q[tag] <= 1'b0;
        if (axi_rresp[1]) failed_q[tag] <= 1'b1;
        if (axi_rlast) live_q[tag] <= 1'b0;
      end
      if (fetch_tag_valid) begin
        live_q[fetch_tag_id]   <= 1'b1;
        clean_q[fetch_tag_id]  <= 1'b1;
        failed_q[fetch_tag_id] <= 1'b0;
        pos_q[fetch_tag_id]    <= {1'b0, fetch_tag_word};
        ring_q[fetch_tag_id]   <= fetch_tag_ring;
        slot_q[fetch_tag_id]   <= fetch_tag_slot;
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < TAGS; entry++) begin
      fill_ok[entry] = clean_q[entry] && ring_q[entry] == rtn_fill_ring &&
          slot_q[entry] == rtn_fill_slot;
    end
  end

  // each row beat followed to the ring write two cycles later, where a stop seen at
  // either stage drops it
  logic beat_ok;
  logic beat_ok_q;
  logic beat_last_q;
  logic [RW-1:0] beat_ring_q;
  logic [AW-1:0] beat_word_q;
  logic [DW-1:0] beat_data_q;
  logic place_ok_q;
  logic place_last_q;
  logic [RW-1:0] place_ring_q;
  logic [AW-1:0] place_word_q;
  logic [DW-1:0] place_data_q;
  logic [R-1:0] ring_write;

  assign beat_ok = beat && row && clean_q[tag] && !axi_rresp[1] && !job_stop;
  assign ring_write = job_stop ? '0 : write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_ok_q  <= 1'b0;
      place_ok_q <= 1'b0;
    end else begin
      beat_ok_q  <= beat_ok;
      place_ok_q <= beat_ok_q && !job_stop;
    end
  end

  always_ff @(posedge clk) begin
    beat_last_q  <= axi_rlast;
    beat_ring_q  <= ring_q[tag];
    beat_word_q  <= AW'({slot_q[tag], pos_q[tag][BW-1:0]});
    beat_data_q  <= axi_rdata;
    place_last_q <= beat_last_q;
    place_ring_q <= beat_ring_q;
    place_word_q <= beat_word_q;
    place_data_q <= beat_data_q;
  end

  // ready
  // a flop that starts in reset is cleared only by the first edge in simulation
  logic started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;

  a_rready_reset :
  assert property (@(posedge clk) !started_q || rst_n || !axi_rready);

  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> axi_rready);

  // tags
  a_tag_not_live :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_tag_valid |-> !live_q[fetch_tag_id]);

  a_beat_live_tag :
  assert property (@(posedge clk) disable iff (!rst_n) beat && row |-> live_q[tag]);

  a_beat_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) beat && row |-> pos_q[tag] < (BW + 1)'(BB));

  a_free_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat && row && axi_rlast |-> ##2 rtn_tag_free && rtn_tag_free_id == $past(tag, 2));

  a_free_only_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    rtn_tag_free |-> $past(beat && row && axi_rlast, 2));

  // a job starts with every row burst of the last one returned
  a_start_no_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_start |-> live_q == '0 && !fetch_tag_valid && !$past(beat && row) && !$past(beat && row, 2));

  // every clean row beat lands once, in its own ring at its own word, with its data, and
  // nothing else is written
  a_beat_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
    place_ok_q && !job_stop |->
      ring_write == (R'(1) << place_ring_q) && write_addr_q == place_word_q &&
        data_q == place_data_q);

  a_write_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_write != '0 |-> place_ok_q && !job_stop);

  // fill notices
  a_fill_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    rtn_fill_valid == (place_ok_q && !job_stop && place_last_q));

  a_fill_with_free :
  assert property (@(posedge clk) disable iff (!rst_n) rtn_fill_valid |-> rtn_tag_free);

  a_fill_no_stop :
  assert property (@(posedge clk) disable iff (!rst_n) rtn_fill_valid |-> !job_stop);

  a_fill_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    rtn_fill_valid |-> clean_q[rtn_tag_free_id] && fill_ok[rtn_tag_free_id]);

  // a row error pulses on the first error beat of its burst only
  a_row_error_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_error |-> ##2 rtn_row_error);

  a_row_error_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    rtn_row_error |-> $past(first_error, 2));

  // routed beats
  a_desc_route :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n, 2) |-> rtn_desc_valid == $past(beat && axi_rid == 7'd64, 2));

  a_table_route :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n, 2) |-> rtn_table_valid == $past(beat && axi_rid == 7'd65, 2));

  // ring ports
  a_grant_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) (rtn_ring_grant & ~tree_ring_read) == '0);

  a_one_ring_written :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_q));

  for (genvar p = 0; p < R; p++) begin : g_ring
    logic clash;
    logic read_once_q;

    assign clash = write_q[p] && !job_stop &&
        (!DEEP || write_addr_q[AW-1] == tree_ring_addr[p*AW+AW-1]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) read_once_q <= 1'b0;
      else if (rtn_ring_grant[p]) read_once_q <= 1'b1;
    end

    a_write_wins :
    assert property (@(posedge clk) disable iff (!rst_n) clash |-> !rtn_ring_grant[p]);

    a_read_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
      tree_ring_read[p] && !clash |-> rtn_ring_grant[p]);

    a_data_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_once_q && !rtn_ring_grant[p] |=> $stable(rtn_ring_data[p*DW+:DW]));
  end
endmodule

bind rsy_dd_rtn rsy_dd_rtn_chk #(
  .R   (RSY_DD_R),
  .DW  (RSY_DD_AXI_DW),
  .TAGS(RSY_DD_RD_TAGS),
  .TW  (RSY_DD_TAG_W),
  .RW  (RSY_DD_ROW_W),
  .SW  (RSY_DD_SLOT_W),
  .BW  (RSY_DD_BURST_W),
  .AW  (RSY_DD_RING_AW),
  .BB  (RSY_DD_BURST_BEATS),
  .DEEP(RSY_DD_RING_WORDS != 64)
) u_chk (
  .*
);

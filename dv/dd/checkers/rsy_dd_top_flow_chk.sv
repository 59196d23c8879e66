module rsy_dd_top_flow_chk #(
  parameter int R = 16,
  parameter int ROW_W = 4,
  parameter int TAG_W = 6,
  parameter int BURST_W = 3,
  parameter int BEAT_BYTES = 64,
  parameter int RD_TAGS = 64,
  parameter int DESC_BEATS = 1
) (
  input logic clk,
  input logic rst_sync_n,
  input logic axi_arvalid,
  input logic axi_arready,
  input logic [6:0] axi_arid,
  input logic [39:0] axi_araddr,
  input logic [7:0] axi_arlen,
  input logic axi_rvalid,
  input logic axi_rready,
  input logic [6:0] axi_rid,
  input logic [1:0] axi_rresp,
  input logic axi_rlast,
  input logic axi_awvalid,
  input logic axi_awready,
  input logic [39:0] axi_awaddr,
  input logic [7:0] axi_awlen,
  input logic axi_bvalid,
  input logic axi_bready,
  input logic regs_enable,
  input logic job_start,
  input logic job_active,
  input logic job_invalid,
  input logic job_stop,
  input logic [2:0] job_status = '0,
  input logic job_abort_done = 1'b0,
  input logic regs_abort = 1'b0,
  input logic rtn_row_error = 1'b0,
  input logic fetch_table_error = 1'b0,
  input logic fetch_range = 1'b0,
  input logic out_write_error = 1'b0,
  input logic job_table,
  input logic job_narrow,
  input logic [3:0] job_c,
  input logic [39:0] job_in_base,
  input logic [31:0] job_in_pitch,
  input logic [24:0] job_len,
  input logic [39:0] job_out_base,
  input logic [31:0] job_out_pitch,
  input logic [24:0] job_tout,
  input logic [39:0] job_table_base,
  input logic [39:0] job_desc_addr,
  input logic job_next_table,
  input logic [39:0] job_next_table_base,
  input logic [3:0] job_next_c,
  input logic job_ev_abort_done,
  input logic fetch_desc_ack,
  input logic fetch_tag_valid,
  input logic [TAG_W-1:0] fetch_tag_id,
  input logic [ROW_W-1:0] fetch_tag_ring,
  input logic [2:0] fetch_tag_slot,
  input logic [BURST_W-1:0] fetch_tag_word,
  input logic fetch_rows_idle,
  input logic rtn_tag_free,
  input logic [TAG_W-1:0] rtn_tag_free_id,
  input logic rtn_fill_valid,
  input logic [ROW_W-1:0] rtn_fill_ring,
  input logic [2:0] rtn_fill_slot,
  input logic rtn_desc_valid,
  input logic rtn_table_valid,
  input logic [R-1:0] tree_slot_free,
  input logic out_record_offer,
  input logic out_done
);
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int SLOTS = 8;
  localparam bit [6:0] DESC_ID = 7'd64;
  localparam bit [6:0] TABLE_ID = 7'd65;

  wire checked = rst_sync_n;

  logic stop_past_q;
  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) stop_past_q <= 1'b0;
    else stop_past_q <= job_stop;
  end
  wire ar_fire = axi_arvalid && axi_arready;
  wire r_fire = axi_rvalid && axi_rready;
  wire aw_fire = axi_awvalid && axi_awready;
  wire b_fire = axi_bvalid && axi_bready;
  wire ar_row = axi_arid < 7'(RD_TAGS);
  wire r_row = axi_rid < 7'(RD_TAGS);
  wire [TAG_W-1:0] r_tag = axi_rid[TAG_W-1:0];
  wire r_good = axi_rresp == 2'b00 && !job_stop;

  // first cycle of each offer
  logic ar_wait_q;
  logic aw_wait_q;
  wire ar_first = axi_arvalid && !ar_wait_q;
  wire aw_first = axi_awvalid && !aw_wait_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ar_wait_q <= 1'b0;
      aw_wait_q <= 1'b0;
    end else begin
      ar_wait_q <= axi_arvalid && !axi_arready;
      aw_wait_q <= axi_awvalid && !axi_awready;
    end
  end

  // running job, from job_start to the completion record's B
  logic running_q;
  logic record_q;
  logic stopped_q;
  wire stop_seen = stopped_q || job_stop;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      running_q <= 1'b0;
      record_q  <= 1'b0;
      stopped_q <= 1'b0;
    end else begin
      if (job_start) running_q <= 1'b1;
      else if (out_done) running_q <= 1'b0;
      if (job_start) record_q <= 1'b0;
      else if (out_record_offer) record_q <= 1'b1;
      if (job_start) stopped_q <= 1'b0;
      else if (job_stop) stopped_q <= 1'b1;
    end
  end

  // reads and writes outstanding at the port
  logic desc_live_q;
  logic [7:0] table_live_q;
  logic [7:0] wr_live_q;
  logic [7:0] desc_beats_q;
  logic [7:0] table_beats_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      desc_live_q <= 1'b0;
      table_live_q <= '0;
      wr_live_q <= '0;
      desc_beats_q <= '0;
      table_beats_q <= '0;
    end else begin
      if (ar_fire && axi_arid == DESC_ID) desc_live_q <= 1'b1;
      else if (r_fire && axi_rlast && axi_rid == DESC_ID) desc_live_q <= 1'b0;
      table_live_q <= table_live_q + 8'(ar_fire && axi_arid == TABLE_ID)
          - 8'(r_fire && axi_rlast && axi_rid == TABLE_ID);
      wr_live_q <= wr_live_q + 8'(aw_fire) - 8'(b_fire);
      desc_beats_q <= desc_beats_q + 8'(r_fire && axi_rid == DESC_ID) - 8'(rtn_desc_valid);
      table_beats_q <= table_beats_q + 8'(r_fire && axi_rid == TABLE_ID) - 8'(rtn_table_valid);
    end
  end

  // shadow tag table
  logic [RD_TAGS-1:0] tag_live_q;
  logic [RD_TAGS-1:0] tag_done_q;
  logic [RD_TAGS-1:0] tag_bad_q;
  logic [7:0] tag_len_q[RD_TAGS];
  logic [7:0] tag_beats_q[RD_TAGS];
  logic [ROW_W-1:0] tag_ring_q[RD_TAGS];
  logic [2:0] tag_slot_q[RD_TAGS];
  wire [RD_TAGS-1:0] tags_returning = tag_live_q & ~tag_done_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      tag_live_q <= '0;
      tag_done_q <= '0;
      tag_bad_q  <= '0;
    end else begin
      if (r_fire && r_row) begin
        tag_beats_q[r_tag] <= tag_beats_q[r_tag] + 1'b1;
        if (!r_good) tag_bad_q[r_tag] <= 1'b1;
        if (axi_rlast) tag_done_q[r_tag] <= 1'b1;
      end
      if (rtn_tag_free) begin
        tag_live_q[rtn_tag_free_id] <= 1'b0;
        tag_done_q[rtn_tag_free_id] <= 1'b0;
      end
      if (fetch_tag_valid) begin
        tag_live_q[fetch_tag_id] <= 1'b1;
        tag_done_q[fetch_tag_id] <= 1'b0;
        tag_bad_q[fetch_tag_id] <= 1'b0;
        tag_len_q[fetch_tag_id] <= axi_arlen + 1'b1;
        tag_beats_q[fetch_tag_id] <= '0;
        tag_ring_q[fetch_tag_id] <= fetch_tag_ring;
        tag_slot_q[fetch_tag_id] <= fetch_tag_slot;
      end
    end
  end

  // ring slots between fill and free
  logic [SLOTS-1:0] slot_used_q[R];
  logic [2:0] slot_order_q[R][SLOTS];
  logic [2:0] ring_head_q[R];
  logic [3:0] ring_count_q[R];
  logic [2:0] ring_last_q[R];
  logic [R-1:0] ring_started_q;
  logic [SLOTS-1:0] fill_due_q[R];
  wire r_complete = r_fire && r_row && axi_rlast && !tag_bad_q[r_tag] && r_good;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ring_started_q <= '0;
      for (int ring = 0; ring < R; ring++) begin
        slot_used_q[ring]  <= '0;
        ring_head_q[ring]  <= '0;
        ring_count_q[ring] <= '0;
        fill_due_q[ring]   <= '0;
      end
    end else if (job_start) begin
      ring_started_q <= '0;
      for (int ring = 0; ring < R; ring++) begin
        slot_used_q[ring]  <= '0;
        ring_head_q[ring]  <= '0;
        ring_count_q[ring] <= '0;
        fill_due_q[ring]   <= '0;
      end
    end else begin
      for (int ring = 0; ring < R; ring++) begin
        logic take;
        logic leave;
        take  = fetch_tag_valid && fetch_tag_ring == ROW_W'(ring);
        leave = tree_slot_free[ring] && ring_count_q[ring] != '0;
        if (leave) begin
          slot_used_q[ring][slot_order_q[ring][ring_head_q[ring]]] <= 1'b0;
          ring_head_q[ring] <= ring_head_q[ring] + 1'b1;
        end
        if (take) begin
          slot_order_q[ring][3'(ring_head_q[ring]+ring_count_q[ring])] <= fetch_tag_slot;
          slot_used_q[ring][fetch_tag_slot] <= 1'b1;
          ring_last_q[ring] <= fetch_tag_slot;
          ring_started_q[ring] <= 1'b1;
          fill_due_q[ring][fetch_tag_slot] <= 1'b0;
        end
        ring_count_q[ring] <= ring_count_q[ring] + 4'(take) - 4'(leave);
        if (r_complete && tag_ring_q[r_tag] == ROW_W'(ring))
          fill_due_q[ring][tag_slot_q[r_tag]] <= 1'b1;
        if (rtn_fill_valid && rtn_fill_ring == ROW_W'(ring))
          fill_due_q[ring][rtn_fill_slot] <= 1'b0;
      end
    end
  end

  logic fill_any;

  always_comb begin
    fill_any = 1'b0;
    for (int ring = 0; ring < R; ring++) fill_any |= fill_due_q[ring] != '0;
  end

  // where the running job's rows, outputs and tables lie
  wire [39:0] ar_bytes = 40'(axi_arlen + 1) << BEAT_SHIFT;
  wire [39:0] aw_bytes = 40'(axi_awlen + 1) << BEAT_SHIFT;
  wire [39:0] row_offset = axi_araddr - job_in_base;
  wire [39:0] row_index = (job_in_pitch != 0) ? row_offset / 40'(job_in_pitch) : '1;
  wire [39:0] row_within = (job_in_pitch != 0) ? row_offset % 40'(job_in_pitch) : '1;
  wire [39:0] row_bytes = ((40'(job_len) << !job_narrow) + 40'(BEAT_BYTES - 1)) >> BEAT_SHIFT
      << BEAT_SHIFT;
  wire row_inside = axi_araddr >= job_in_base && row_index < (40'd1 << job_c)
      && row_within + ar_bytes <= row_bytes;
  wire [39:0] out_offset = axi_awaddr - job_out_base;
  wire [39:0] out_index = (job_out_pitch != 0) ? out_offset / 40'(job_out_pitch) : '1;
  wire [39:0] out_within = (job_out_pitch != 0) ? out_offset % 40'(job_out_pitch) : '1;
  wire out_inside = axi_awaddr >= job_out_base && out_index < (40'd1 << job_c)
      && out_within + aw_bytes <= 40'(job_tout) << 1;
  wire [39:0] table_end = job_table_base + ((40'd2 << job_c) + 40'(BEAT_BYTES - 1) >> BEAT_SHIFT
      << BEAT_SHIFT);
  wire [39:0] next_table_end = job_next_table_base + ((40'd2 << job_next_c) + 40'(BEAT_BYTES - 1)
      >> BEAT_SHIFT << BEAT_SHIFT);
  wire table_inside = axi_araddr >= job_table_base && axi_araddr + ar_bytes <= table_end;
  wire next_table_inside = axi_araddr >= job_next_table_base
      && axi_araddr + ar_bytes <= next_table_end;

  wire [2:0] oldest_slot = slot_order_q[fetch_tag_ring][ring_head_q[fetch_tag_ring]];
  wire oldest_leaving = tree_slot_free[fetch_tag_ring] && ring_count_q[fetch_tag_ring] != '0
      && oldest_slot == fetch_tag_slot;

  // tag table follows the AR channel
  a_tag_on_ar :
  assert property (@(posedge clk) !checked || fetch_tag_valid == (ar_fire && ar_row));

  a_tag_fields :
  assert property (@(posedge clk) !checked || !fetch_tag_valid
      || fetch_tag_id == axi_arid[TAG_W-1:0]
      && fetch_tag_word == axi_araddr[BEAT_SHIFT+:BURST_W]);

  a_tag_unused :
  assert property (@(posedge clk) !checked || !fetch_tag_valid || !tag_live_q[fetch_tag_id]);

  a_desc_ack :
  assert property (@(posedge clk) !checked || fetch_desc_ack == (ar_fire && axi_arid == DESC_ID));

  // every beat lands once
  a_beat_outstanding :
  assert property (@(posedge clk) !checked || !(r_fire && r_row)
      || tag_live_q[r_tag] && !tag_done_q[r_tag]);

  a_beat_count :
  assert property (@(posedge clk) !checked || !(r_fire && r_row)
      || axi_rlast == (tag_beats_q[r_tag] + 1'b1 == tag_len_q[r_tag]));

  a_free_after_last :
  assert property (@(posedge clk) !checked || !rtn_tag_free || tag_done_q[rtn_tag_free_id]);

  a_fill_due :
  assert property (@(posedge clk) !checked || !rtn_fill_valid
      || fill_due_q[rtn_fill_ring][rtn_fill_slot]);

  a_desc_beats :
  assert property (@(posedge clk) !checked || !rtn_desc_valid || desc_beats_q != '0
      || r_fire && axi_rid == DESC_ID);

  a_table_beats :
  assert property (@(posedge clk) !checked || !rtn_table_valid || table_beats_q != '0
      || r_fire && axi_rid == TABLE_ID);

  // ring slots
  a_slot_free :
  assert property (@(posedge clk) !checked || !fetch_tag_valid
      || !slot_used_q[fetch_tag_ring][fetch_tag_slot] || oldest_leaving);

  a_slot_filled :
  assert property (@(posedge clk) !checked || !fetch_tag_valid || stop_seen
      || !fill_due_q[fetch_tag_ring][fetch_tag_slot]);

  a_slot_order :
  assert property (@(posedge clk) !checked || !fetch_tag_valid || !ring_started_q[fetch_tag_ring]
      || fetch_tag_slot == ring_last_q[fetch_tag_ring] + 1'b1);

  for (genvar ring = 0; ring < R; ring++) begin : g_ring
    a_free_used :
    assert property (@(posedge clk) !checked || !tree_slot_free[ring] || stop_seen
        || ring_count_q[ring] != '0);
  end

  // jobs one at a time
  a_active :
  assert property (@(posedge clk) !checked || job_active == (job_start || running_q));

  a_start_idle :
  assert property (@(posedge clk) !checked || !job_start || !running_q && regs_enable
      && tag_live_q == '0);

  a_start_filled :
  assert property (@(posedge clk) !checked || !job_start || stop_seen || !fill_any);

  // row reads only inside the running job, before its completion record
  a_row_in_job :
  assert property (@(posedge clk) !checked || !(axi_arvalid && ar_row)
      || running_q && !record_q && !job_invalid);

  // an AR decided in the cycle before the stop can still go out in its first cycle
  a_row_not_stopped :
  assert property (@(posedge clk) !checked || !(ar_first && ar_row) || !(job_stop && stop_past_q));

  // a held descriptor's table AR can still go out in the cycle after the PREADY cycle of
  // the write that discards it, in which job_next_table is still high, and never later
  a_table_in_job :
  assert property (@(posedge clk) !checked || !(ar_first && axi_arid == TABLE_ID) || job_next_table
      || job_start || running_q && job_table && !job_invalid && !(job_stop && stop_past_q)
      && !record_q);

  a_row_address :
  assert property (@(posedge clk) !checked || !(ar_first && ar_row) || row_inside);

  a_table_address :
  assert property (@(posedge clk) !checked || !(ar_first && axi_arid == TABLE_ID)
      || job_next_table && next_table_inside || (running_q || job_start) && job_table
      && table_inside);

  // output bursts only inside the running job, the completion record last
  a_out_in_job :
  assert property (@(posedge clk) !checked || !aw_first || out_record_offer
      || running_q && !record_q && !job_invalid && !job_stop);

  a_out_address :
  assert property (@(posedge clk) !checked || !aw_first || out_record_offer || out_inside);

  a_record_offer :
  assert property (@(posedge clk) !checked || !out_record_offer || aw_first && running_q
      && !record_q && axi_awaddr == job_desc_addr && int'(axi_awlen) == DESC_BEATS - 1);

  a_record_after_reads :
  assert property (@(posedge clk) !checked || !out_record_offer || fetch_rows_idle
      && tags_returning == '0);

  a_record_after_writes :
  assert property (@(posedge clk) !checked || !out_record_offer || wr_live_q == '0);

  a_done_after_record :
  assert property (@(posedge clk) !checked || !out_done || record_q && running_q && !job_start);

  // status at the record from the stop events of the job, aborts aside
  logic [2:0] events_q;
  logic aborted_q;
  wire [2:0] events_now = events_q | {out_write_error, fetch_range,
                                      rtn_row_error || fetch_table_error};
  wire [2:0] status_expected = events_now[0] ? 3'd3 : events_now[1] ? 3'd2
      : events_now[2] ? 3'd4 : 3'd0;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      events_q  <= '0;
      aborted_q <= 1'b0;
    end else if (job_start) begin
      events_q  <= '0;
      aborted_q <= 1'b0;
    end else begin
      events_q <= events_now;
      if (regs_abort) aborted_q <= 1'b1;
    end
  end

  a_record_status :
  assert property (@(posedge clk) !checked || !out_record_offer || job_invalid || aborted_q
      || regs_abort || job_status == status_expected);

  // STATUS.ABORT_DONE rises with its event, and an ABORT write clears it before the next one
  logic abort_pending_q;
  logic abort_low_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      abort_pending_q <= 1'b0;
      abort_low_q <= 1'b0;
    end else begin
      if (regs_abort) begin
        abort_pending_q <= 1'b1;
        abort_low_q <= 1'b0;
      end else if (job_ev_abort_done) begin
        abort_pending_q <= 1'b0;
      end else if (abort_pending_q && !job_abort_done) begin
        abort_low_q <= 1'b1;
      end
    end
  end

  a_abort_done_rise :
  assert property (@(posedge clk) !checked || !(job_abort_done && !$past(job_abort_done))
      || job_ev_abort_done || $past(job_ev_abort_done));

  a_abort_done_cleared :
  assert property (@(posedge clk) !checked || !(job_ev_abort_done && abort_pending_q)
      || abort_low_q || !job_abort_done);

  // abort done only once everything has returned
  a_abort_done :
  assert property (@(posedge clk) !checked || !job_ev_abort_done || !running_q
      && tags_returning == '0 && !desc_live_q && table_live_q == '0 && wr_live_q == '0);
endmodule

bind rsy_dd_top rsy_dd_top_flow_chk #(
  .R         (RSY_DD_R),
  .ROW_W     (RSY_DD_ROW_W),
  .TAG_W     (RSY_DD_TAG_W),
  .BURST_W   (RSY_DD_BURST_W),
  .BEAT_BYTES(RSY_DD_BEAT_BYTES),
  .RD_TAGS   (RSY_DD_RD_TAGS),
  .DESC_BEATS(RSY_DD_DESC_BEATS)
) u_flow_chk (
  .clk              (clk),
  .rst_sync_n       (rst_sync_n),
  .axi_arvalid      (axi_arvalid),
  .axi_arready      (axi_arready),
  .axi_arid         (axi_arid),
  .axi_araddr       (axi_araddr),
  .axi_arlen        (axi_arlen),
  .axi_rvalid       (axi_rvalid),
  .axi_rready       (axi_rready),
  .axi_rid          (axi_rid),
  .axi_rresp        (axi_rresp),
  .axi_rlast        (axi_rlast),
  .axi_awvalid      (axi_awvalid),
  .axi_awready      (axi_awready),
  .axi_awaddr       (axi_awaddr),
  .axi_awlen        (axi_awlen),
  .axi_bvalid       (axi_bvalid),
  .axi_bready       (axi_bready),
  .regs_enable      (regs_enable),
  .job_start        (job_start),
  .job_active       (job_active),
  .job_invalid      (job_invalid),
  .job_stop         (job_stop),
  .job_status       (job_status),
  .job_abort_done   (job_abort_done),
  .regs_abort       (regs_abort),
  .rtn_row_error    (rtn_row_error),
  .fetch_table_error(fetch_table_error),
  .fetch_range      (fetch_range),
  .out_write_error  (out_write_error),
  .job_table        (job_table),
  .job_narrow       (job_narrow),
  .job_c            (job_c),
  .job_in_base      (job_in_base),
  .job_in_pitch     (job_in_pitch),
  .job_len          (job_len),
  .job_out_base     (job_out_base),
  .job_out_pitch    (job_out_pitch),
  .job_tout         (job_tout),
  .job_table_base   (job_table_base),
  .job_desc_addr    (job_desc_addr),
  .job_next_table   (job_next_table),
  .job_next_table_base(job_next_table_base),
  .job_next_c       (job_next_c),
  .job_ev_abort_done(job_ev_abort_done),
  .fetch_desc_ack   (fetch_desc_ack),
  .fetch_tag_valid  (fetch_tag_valid),
  .fetch_tag_id     (fetch_tag_id),
  .fetch_tag_ring   (fetch_tag_ring),
  .fetch_tag_slot   (fetch_tag_slot),
  .fetch_tag_word   (fetch_tag_word),
  .fetch_rows_idle  (fetch_rows_idle),
  .rtn_tag_free     (rtn_tag_free),
  .rtn_tag_free_id  (rtn_tag_free_id),
  .rtn_fill_valid   (rtn_fill_valid),
  .rtn_fill_ring    (rtn_fill_ring),
  .rtn_fill_slot    (rtn_fill_slot),
  .rtn_desc_valid   (rtn_desc_valid),
  .rtn_table_valid  (rtn_table_valid),
  .tree_slot_free   (tree_slot_free),
  .out_record_offer (out_record_offer),
  .out_done         (out_done)
);

module rsy_dd_fetch (
  clk,
  rst_n,
  axi_arvalid,
  axi_arready,
  axi_arid,
  axi_araddr,
  axi_arlen,
  axi_arsize,
  axi_arburst,
  job_start,
  job_active,
  job_invalid,
  job_stop,
  job_in_base,
  job_table_base,
  job_in_pitch,
  job_len,
  job_tout,
  job_c,
  job_s,
  job_k,
  job_narrow,
  job_table,
  job_next_table,
  job_next_table_base,
  job_next_c,
  job_next_discard,
  job_next_wait,
  job_desc_req,
  job_desc_addr_req,
  rtn_tag_free,
  rtn_tag_free_id,
  rtn_table_valid,
  rtn_table_data,
  rtn_table_resp,
  rtn_table_last,
  tree_slot_free,
  fetch_desc_ack,
  fetch_tag_valid,
  fetch_tag_id,
  fetch_tag_ring,
  fetch_tag_slot,
  fetch_tag_word,
  fetch_stream_valid,
  fetch_stream_word,
  fetch_stream_lane,
  fetch_range,
  fetch_table_error,
  fetch_rows_idle,
  fetch_idle
);
  `include "rsy_dd_params.vh"

  localparam R = RSY_DD_R;
  localparam RW = RSY_DD_ROW_W;
  localparam AW = RSY_DD_AXI_AW;
  localparam DW = RSY_DD_AXI_DW;
  localparam TW = RSY_DD_TAG_W;
  localparam BW = RSY_DD_BURST_W;
  localparam LW = RSY_DD_LANE_W;
  localparam SW = RSY_DD_SLOT_W;
  localparam QW = RSY_DD_CROW_W - RSY_DD_LOG2R;
  localparam BEAT_SHIFT = RSY_DD_LOG2_BEAT_S16 + 1;
  localparam BA_W = AW - BEAT_SHIFT;
  localparam NB_W = RSY_DD_LEN_W + 2 - BEAT_SHIFT;
  localparam SLICE_W = R * RSY_DD_OFFSET_W;

  input wire clk;
  input wire rst_n;
  output wire axi_arvalid;
  input wire axi_arready;
  output wire [RSY_DD_AXI_IDW-1:0] axi_arid;
  output wire [AW-1:0] axi_araddr;
  output wire [7:0] axi_arlen;
  output wire [2:0] axi_arsize;
  output wire [1:0] axi_arburst;
  input wire job_start;
  input wire job_active;
  input wire job_invalid;
  input wire job_stop;
  input wire [AW-1:0] job_in_base;
  input wire [AW-1:0] job_table_base;
  input wire [RSY_DD_PITCH_W-1:0] job_in_pitch;
  input wire [RSY_DD_LEN_W-1:0] job_len;
  input wire [RSY_DD_LEN_W-1:0] job_tout;
  input wire [3:0] job_c;
  input wire [3:0] job_s;
  input wire [RSY_DD_K_W-1:0] job_k;
  input wire job_narrow;
  input wire job_table;
  input wire job_next_table;
  input wire [AW-1:0] job_next_table_base;
  input wire [3:0] job_next_c;
  input wire job_next_discard;
  input wire job_next_wait;
  input wire job_desc_req;
  input wire [AW-1:0] job_desc_addr_req;
  input wire rtn_tag_free;
  input wire [TW-1:0] rtn_tag_free_id;
  input wire rtn_table_valid;
  input wire [DW-1:0] rtn_table_data;
  input wire [1:0] rtn_table_resp;
  input wire rtn_table_last;
  input wire [R-1:0] tree_slot_free;
  output wire fetch_desc_ack;
  output wire fetch_tag_valid;
  output wire [TW-1:0] fetch_tag_id;
  output wire [RW-1:0] fetch_tag_ring;
  output wire [SW-1:0] fetch_tag_slot;
  output wire [BW-1:0] fetch_tag_word;
  output wire [R-1:0] fetch_stream_valid;
  output wire [R*BW-1:0] fetch_stream_word;
  output wire [R*LW-1:0] fetch_stream_lane;
  output wire fetch_range;
  output wire fetch_table_error;
  output wire fetch_rows_idle;
  output wire fetch_idle;

  // Reads stop in the cycle this unit finds a RANGE row or a table error, one
  // cycle ahead of its own pulse, because job_stop follows that pulse at once
  // and no read may be first offered while job_stop is high.
  reg halt_q;
  wire walk_range_next;
  wire tab_error_next;
  wire stop_now;
  wire job_run;
  wire job_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_q <= 1'b0;
    end else if (job_start) begin
      halt_q <= tab_error_next;
    end else if (walk_range_next || tab_error_next) begin
      halt_q <= 1'b1;
    end
  end

  // the generators and the fill arbiter see registered terms only, the AR also this cycle's finds
  assign stop_now = walk_range_next || tab_error_next;
  assign job_run = job_active && !job_stop && !halt_q;
  assign job_go = job_run && !stop_now;

  // walker to generators
  wire [R-1:0] walk_reserve;
  wire [R-1:0] walk_write;
  wire [BA_W-1:0] walk_beat;
  wire [NB_W-1:0] walk_beats;
  wire [LW-1:0] walk_lane;

  // walker to table buffer
  wire tab_rd_valid;
  wire [QW-2:0] tab_rd_beat;
  wire tab_rd_half;
  wire tab_rd_last;
  wire tab_rd_ready;
  wire [SLICE_W-1:0] tab_rd_data;

  // table reads
  wire tab_req_valid;
  wire [AW-1:0] tab_req_addr;
  wire [BW:0] tab_req_len;
  wire tab_take;
  wire tab_run_idle;
  wire tab_idle;
  wire ar_desc_wait;

  // generators
  wire [R-1:0] gen_room;
  wire [R-1:0] gen_req;
  wire [R*4-1:0] gen_key;
  wire [R*BA_W-1:0] gen_beat;
  wire [R*(BW+1)-1:0] gen_len;
  wire [R*SW-1:0] gen_slot;
  wire [R-1:0] gen_first;
  wire [R*LW-1:0] gen_lane;
  wire [R-1:0] gen_grant;

  // fill arbiter, tags and AR
  wire arb_valid;
  wire arb_empty;
  wire [BA_W-1:0] row_beat;
  wire [BW:0] row_len;
  wire [RW-1:0] row_ring;
  wire [SW-1:0] row_slot;
  wire row_first;
  wire [LW-1:0] row_lane;
  wire row_valid;
  wire row_take;
  wire tag_avail;
  wire [TW-1:0] tag_id;
  wire tag_all_free;

  rsy_dd_fetch_walk u_walk (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_start      (job_start),
    .job_active     (job_active),
    .job_invalid    (job_invalid),
    .job_stop       (job_stop),
    .job_in_base    (job_in_base),
    .job_in_pitch   (job_in_pitch),
    .job_len        (job_len),
    .job_tout       (job_tout),
    .job_c          (job_c),
    .job_s          (job_s),
    .job_k          (job_k),
    .job_narrow     (job_narrow),
    .job_table      (job_table),
    .gen_room       (gen_room),
    .tab_rd_ready   (tab_rd_ready),
    .tab_rd_data    (tab_rd_data),
    .tab_rd_valid   (tab_rd_valid),
    .tab_rd_beat    (tab_rd_beat),
    .tab_rd_half    (tab_rd_half),
    .tab_rd_last    (tab_rd_last),
    .walk_reserve   (walk_reserve),
    .walk_write     (walk_write),
    .walk_beat      (walk_beat),
    .walk_beats     (walk_beats),
    .walk_lane      (walk_lane),
    .walk_range     (fetch_range),
    .walk_range_next(walk_range_next)
  );

  rsy_dd_fetch_table u_table (
    .clk                (clk),
    .rst_n              (rst_n),
    .job_start          (job_start),
    .job_run            (job_run),
    .job_go             (job_go),
    .job_invalid        (job_invalid),
    .job_table          (job_table),
    .job_table_base     (job_table_base),
    .job_c              (job_c),
    .job_next_table     (job_next_table),
    .job_next_table_base(job_next_table_base),
    .job_next_c         (job_next_c),
    .job_next_discard   (job_next_discard),
    .job_next_wait      (job_next_wait),
    .rtn_table_valid    (rtn_table_valid),
    .rtn_table_data     (rtn_table_data),
    .rtn_table_resp     (rtn_table_resp),
    .rtn_table_last     (rtn_table_last),
    .tab_rd_valid       (tab_rd_valid),
    .tab_rd_beat        (tab_rd_beat),
    .tab_rd_half        (tab_rd_half),
    .tab_rd_last        (tab_rd_last),
    .tab_rd_ready       (tab_rd_ready),
    .tab_rd_data        (tab_rd_data),
    .tab_take           (tab_take),
    .tab_req_valid      (tab_req_valid),
    .tab_req_addr       (tab_req_addr),
    .tab_req_len        (tab_req_len),
    .tab_error          (fetch_table_error),
    .tab_error_next     (tab_error_next),
    .tab_run_idle       (tab_run_idle),
    .tab_idle           (tab_idle)
  );


  genvar ring;
  generate
    for (ring = 0; ring < R; ring = ring + 1) begin : g_gen
      rsy_dd_fetch_gen u_gen (
        .clk         (clk),
        .rst_n       (rst_n),
        .job_start   (job_start),
        .job_go      (job_run),
        .walk_reserve(walk_reserve[ring]),
        .walk_write  (walk_write[ring]),
        .walk_beat   (walk_beat),
        .walk_beats  (walk_beats),
        .walk_lane   (walk_lane),
        .gen_grant   (gen_grant[ring]),
        .slot_free   (tree_slot_free[ring]),
        .gen_room    (gen_room[ring]),
        .gen_req     (gen_req[ring]),
        .gen_key     (gen_key[ring*4+:4]),
        .gen_beat    (gen_beat[ring*BA_W+:BA_W]),
        .gen_len     (gen_len[ring*(BW+1)+:BW+1]),
        .gen_slot    (gen_slot[ring*SW+:SW]),
        .gen_first   (gen_first[ring]),
        .gen_lane    (gen_lane[ring*LW+:LW])
      );
    end
  endgenerate

  rsy_dd_fetch_arb u_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .job_start(job_start),
    .job_go   (job_run),
    .gen_req  (gen_req),
    .gen_key  (gen_key),
    .gen_beat (gen_beat),
    .gen_len  (gen_len),
    .gen_slot (gen_slot),
    .gen_first(gen_first),
    .gen_lane (gen_lane),
    .gen_grant(gen_grant),
    .row_take (row_take),
    .row_valid(arb_valid),
    .row_beat (row_beat),
    .row_len  (row_len),
    .row_ring (row_ring),
    .row_slot (row_slot),
    .row_first(row_first),
    .row_lane (row_lane),
    .arb_empty(arb_empty)
  );

  rsy_dd_fetch_tags u_tags (
    .clk         (clk),
    .rst_n       (rst_n),
    .tag_alloc   (row_take),
    .tag_free    (rtn_tag_free),
    .tag_free_id (rtn_tag_free_id),
    .tag_avail   (tag_avail),
    .tag_id      (tag_id),
    .tag_all_free(tag_all_free)
  );

  // a granted burst goes to the AR channel only while the job runs
  assign row_valid = arb_valid && job_go;

  rsy_dd_fetch_ar u_ar (
    .clk               (clk),
    .rst_n             (rst_n),
    .axi_arvalid       (axi_arvalid),
    .axi_arready       (axi_arready),
    .axi_arid          (axi_arid),
    .axi_araddr        (axi_araddr),
    .axi_arlen         (axi_arlen),
    .axi_arsize        (axi_arsize),
    .axi_arburst       (axi_arburst),
    .job_desc_req      (job_desc_req),
    .job_desc_addr_req (job_desc_addr_req),
    .tab_req_valid     (tab_req_valid),
    .tab_req_addr      (tab_req_addr),
    .tab_req_len       (tab_req_len),
    .tab_take          (tab_take),
    .row_valid         (row_valid),
    .row_beat          (row_beat),
    .row_len           (row_len),
    .row_ring          (row_ring),
    .row_slot          (row_slot),
    .row_first         (row_first),
    .row_lane          (row_lane),
    .row_take          (row_take),
    .tag_avail         (tag_avail),
    .tag_id            (tag_id),
    .fetch_desc_ack    (fetch_desc_ack),
    .ar_desc_wait      (ar_desc_wait),
    .fetch_tag_valid   (fetch_tag_valid),
    .fetch_tag_id      (fetch_tag_id),
    .fetch_tag_ring    (fetch_tag_ring),
    .fetch_tag_slot    (fetch_tag_slot),
    .fetch_tag_word    (fetch_tag_word),
    .fetch_stream_valid(fetch_stream_valid),
    .fetch_stream_word (fetch_stream_word),
    .fetch_stream_lane (fetch_stream_lane)
  );

  // a row request still in the AR register holds its tag, so it counts here
  assign fetch_rows_idle = tag_all_free && arb_empty && tab_run_idle;
  // a descriptor AR offered but not yet accepted counts too, as the job may have
  // withdrawn its request by then
  assign fetch_idle = tag_all_free && arb_empty && tab_idle && !ar_desc_wait;

endmodule

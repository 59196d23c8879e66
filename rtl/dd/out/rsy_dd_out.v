module rsy_dd_out (
  clk,
  rst_n,
  axi_awvalid,
  axi_awready,
  axi_awid,
  axi_awaddr,
  axi_awlen,
  axi_awsize,
  axi_awburst,
  axi_wvalid,
  axi_wready,
  axi_wdata,
  axi_wstrb,
  axi_wlast,
  axi_bvalid,
  axi_bready,
  axi_bid,
  axi_bresp,
  job_start,
  job_active,
  job_invalid,
  job_stop,
  job_status,
  job_out_base,
  job_out_pitch,
  job_tout,
  job_c,
  job_tag,
  job_desc_addr,
  tree_out_valid,
  tree_out_keep,
  tree_out_data,
  tree_out_sat,
  fetch_rows_idle,
  out_tree_ready,
  out_write_error,
  out_record_offer,
  out_done,
  out_done_resp,
  out_writes_idle,
  out_wbeat,
  out_sat_inc
);
  `include "rsy_dd_params.vh"

  localparam R = RSY_DD_R;
  localparam ROW_W = RSY_DD_ROW_W;
  localparam DW = RSY_DD_AXI_DW;
  localparam BW = RSY_DD_BURST_W;
  localparam POS_W = RSY_DD_BURST_W + 1;
  localparam NB_W = RSY_DD_LEN_W - RSY_DD_LOG2_BEAT_S16;
  localparam CNT_W = 6;
  localparam SAT_W = RSY_DD_SAT_INC_W;

  input wire clk;
  input wire rst_n;
  output wire axi_awvalid;
  input wire axi_awready;
  output wire [RSY_DD_AXI_IDW-1:0] axi_awid;
  output wire [RSY_DD_AXI_AW-1:0] axi_awaddr;
  output wire [7:0] axi_awlen;
  output wire [2:0] axi_awsize;
  output wire [1:0] axi_awburst;
  output wire axi_wvalid;
  input wire axi_wready;
  output wire [DW-1:0] axi_wdata;
  output wire [RSY_DD_AXI_SW-1:0] axi_wstrb;
  output wire axi_wlast;
  input wire axi_bvalid;
  output wire axi_bready;
  input wire [RSY_DD_AXI_IDW-1:0] axi_bid;
  input wire [1:0] axi_bresp;
  input wire job_start;
  input wire job_active;
  input wire job_invalid;
  input wire job_stop;
  input wire [RSY_DD_STATUS_W-1:0] job_status;
  input wire [RSY_DD_AXI_AW-1:0] job_out_base;
  input wire [RSY_DD_PITCH_W-1:0] job_out_pitch;
  input wire [RSY_DD_LEN_W-1:0] job_tout;
  input wire [3:0] job_c;
  input wire [RSY_DD_JTAG_W-1:0] job_tag;
  input wire [RSY_DD_AXI_AW-1:0] job_desc_addr;
  input wire tree_out_valid;
  input wire tree_out_keep;
  input wire [R*2*RSY_DD_SAMPLE_W-1:0] tree_out_data;
  input wire [R*2-1:0] tree_out_sat;
  input wire fetch_rows_idle;
  output wire out_tree_ready;
  output wire out_write_error;
  output wire out_record_offer;
  output wire out_done;
  output wire [1:0] out_done_resp;
  output wire out_writes_idle;
  output wire out_wbeat;
  output wire [SAT_W-1:0] out_sat_inc;

  // set-up
  wire setup_valid;
  wire [ROW_W-1:0] setup_row;
  wire [POS_W-1:0] setup_pos;
  wire cfg_run;
  wire [NB_W-1:0] cfg_nbeats;
  wire [POS_W-1:0] cfg_row_step;

  // assemblers to buffer
  wire [R-1:0] hold_valid;
  wire [R*DW-1:0] hold_data;
  wire [R*POS_W-1:0] hold_pos;
  wire [R-1:0] hold_end;
  wire [R*SAT_W-1:0] hold_sat;
  wire [R-1:0] hold_take;
  wire [R*CNT_W-1:0] burst_count;
  wire round_push;
  wire [R-1:0] round_mask;
  wire rounds_empty;
  wire round_room;

  // bursts
  wire issue;
  wire aw_busy;
  wire aw_pending;
  wire [ROW_W-1:0] wcmd_row;
  wire [POS_W-1:0] wcmd_pos;
  wire [BW-1:0] wcmd_last_beat;
  wire wcmd_room;
  wire all_issued;
  wire aw_room;

  // buffer reads and releases
  wire read;
  wire [ROW_W-1:0] read_row;
  wire [POS_W-1:0] read_pos;
  wire [DW-1:0] read_data;
  wire [SAT_W-1:0] read_sat;
  wire release_valid;
  wire [ROW_W-1:0] release_row;
  wire [POS_W-1:0] release_pos;
  wire [SAT_W-1:0] release_sat;

  // completion record
  wire rec_start;
  wire rec_push;
  wire [DW-1:0] rec_data;
  wire rec_last;

  rsy_dd_out_asm u_asm (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_start     (job_start),
    .job_stop      (job_stop),
    .setup_valid   (setup_valid),
    .setup_row     (setup_row),
    .setup_pos     (setup_pos),
    .cfg_run       (cfg_run),
    .cfg_nbeats    (cfg_nbeats),
    .cfg_row_step  (cfg_row_step),
    .round_room    (round_room),
    .round_push    (round_push),
    .round_mask    (round_mask),
    .tree_out_valid(tree_out_valid),
    .tree_out_keep (tree_out_keep),
    .tree_out_data (tree_out_data),
    .tree_out_sat  (tree_out_sat),
    .out_tree_ready(out_tree_ready),
    .hold_take     (hold_take),
    .hold_valid    (hold_valid),
    .hold_data     (hold_data),
    .hold_pos      (hold_pos),
    .hold_end      (hold_end),
    .hold_sat      (hold_sat)
  );

  rsy_dd_out_buf u_buf (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (job_start),
    .hold_valid   (hold_valid),
    .hold_data    (hold_data),
    .hold_pos     (hold_pos),
    .hold_end     (hold_end),
    .hold_sat     (hold_sat),
    .hold_take    (hold_take),
    .read         (read),
    .read_row     (read_row),
    .read_pos     (read_pos),
    .read_data    (read_data),
    .read_sat     (read_sat),
    .release_valid(release_valid),
    .release_row  (release_row),
    .release_pos  (release_pos),
    .burst_count  (burst_count)
  );

  rsy_dd_out_sched u_sched (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_start     (job_start),
    .job_stop      (job_stop),
    .job_out_base  (job_out_base),
    .job_out_pitch (job_out_pitch),
    .job_tout      (job_tout),
    .job_c         (job_c),
    .job_desc_addr (job_desc_addr),
    .burst_count   (burst_count),
    .round_push    (round_push),
    .round_mask    (round_mask),
    .rounds_empty  (rounds_empty),
    .round_room    (round_room),
    .aw_room       (aw_room),
    .wcmd_room     (wcmd_room),
    .rec_start     (rec_start),
    .axi_awvalid   (axi_awvalid),
    .axi_awready   (axi_awready),
    .axi_awid      (axi_awid),
    .axi_awaddr    (axi_awaddr),
    .axi_awlen     (axi_awlen),
    .axi_awsize    (axi_awsize),
    .axi_awburst   (axi_awburst),
    .setup_valid   (setup_valid),
    .setup_row     (setup_row),
    .setup_pos     (setup_pos),
    .cfg_run       (cfg_run),
    .cfg_nbeats    (cfg_nbeats),
    .cfg_row_step  (cfg_row_step),
    .issue         (issue),
    .aw_pending    (aw_pending),
    .aw_busy       (aw_busy),
    .wcmd_row      (wcmd_row),
    .wcmd_pos      (wcmd_pos),
    .wcmd_last_beat(wcmd_last_beat),
    .all_issued    (all_issued)
  );

  rsy_dd_out_w u_w (
    .clk           (clk),
    .rst_n         (rst_n),
    .wcmd_valid    (issue),
    .wcmd_row      (wcmd_row),
    .wcmd_pos      (wcmd_pos),
    .wcmd_last_beat(wcmd_last_beat),
    .wcmd_room     (wcmd_room),
    .aw_pending    (aw_pending),
    .read          (read),
    .read_row      (read_row),
    .read_pos      (read_pos),
    .read_data     (read_data),
    .read_sat      (read_sat),
    .rec_push      (rec_push),
    .rec_data      (rec_data),
    .rec_last      (rec_last),
    .axi_wvalid    (axi_wvalid),
    .axi_wready    (axi_wready),
    .axi_wdata     (axi_wdata),
    .axi_wstrb     (axi_wstrb),
    .axi_wlast     (axi_wlast),
    .release_valid (release_valid),
    .release_row   (release_row),
    .release_pos   (release_pos),
    .release_sat   (release_sat)
  );

  rsy_dd_out_rec u_rec (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_start       (job_start),
    .job_active      (job_active),
    .job_invalid     (job_invalid),
    .job_stop        (job_stop),
    .job_status      (job_status),
    .job_tag         (job_tag),
    .fetch_rows_idle (fetch_rows_idle),
    .all_issued      (all_issued),
    .rounds_empty    (rounds_empty),
    .issue           (issue),
    .aw_pending      (aw_pending),
    .aw_busy         (aw_busy),
    .wbeat           (release_valid),
    .wbeat_sat       (release_sat),
    .axi_bvalid      (axi_bvalid),
    .axi_bready      (axi_bready),
    .axi_bresp       (axi_bresp),
    .aw_room         (aw_room),
    .rec_start       (rec_start),
    .rec_push        (rec_push),
    .rec_data        (rec_data),
    .rec_last        (rec_last),
    .out_write_error (out_write_error),
    .out_record_offer(out_record_offer),
    .out_done        (out_done),
    .out_done_resp   (out_done_resp),
    .out_writes_idle (out_writes_idle),
    .out_wbeat       (out_wbeat),
    .out_sat_inc     (out_sat_inc)
  );

endmodule

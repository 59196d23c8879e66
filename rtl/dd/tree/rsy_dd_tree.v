module rsy_dd_tree (
  clk,
  rst_n,
  job_start,
  job_active,
  job_invalid,
  job_stop,
  job_c,
  job_k,
  job_tout,
  job_narrow,
  job_shift,
  fetch_stream_valid,
  fetch_stream_word,
  fetch_stream_lane,
  rtn_fill_valid,
  rtn_fill_ring,
  rtn_fill_slot,
  rtn_ring_grant,
  rtn_ring_data,
  out_tree_ready,
  tree_slot_free,
  tree_ring_read,
  tree_ring_addr,
  tree_out_valid,
  tree_out_keep,
  tree_out_data,
  tree_out_sat,
  tree_wait_ring,
  tree_wait_out
);
  `include "rsy_dd_params.vh"

  localparam R = RSY_DD_R;
  localparam N = 2 * RSY_DD_R;
  localparam XW = RSY_DD_SAMPLE_W;
  localparam DW = RSY_DD_AXI_DW;
  localparam BW = RSY_DD_BURST_W;
  localparam LW = RSY_DD_LANE_W;
  localparam AW = RSY_DD_RING_AW;
  localparam LENW = RSY_DD_LEN_W;
  localparam KW = RSY_DD_K_W;
  localparam HW = RSY_DD_SHIFT_W;
  localparam LEVELS = RSY_DD_LOG2R;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire job_active;
  input wire job_invalid;
  input wire job_stop;
  input wire [3:0] job_c;
  input wire [KW-1:0] job_k;
  input wire [LENW-1:0] job_tout;
  input wire job_narrow;
  input wire [HW-1:0] job_shift;
  input wire [R-1:0] fetch_stream_valid;
  input wire [R*BW-1:0] fetch_stream_word;
  input wire [R*LW-1:0] fetch_stream_lane;
  input wire rtn_fill_valid;
  input wire [RSY_DD_ROW_W-1:0] rtn_fill_ring;
  input wire [RSY_DD_SLOT_W-1:0] rtn_fill_slot;
  input wire [R-1:0] rtn_ring_grant;
  input wire [R*DW-1:0] rtn_ring_data;
  input wire out_tree_ready;
  output wire [R-1:0] tree_slot_free;
  output wire [R-1:0] tree_ring_read;
  output wire [R*AW-1:0] tree_ring_addr;
  output wire tree_out_valid;
  output wire tree_out_keep;
  output wire [N*XW-1:0] tree_out_data;
  output wire [N-1:0] tree_out_sat;
  output wire tree_wait_ring;
  output wire tree_wait_out;

  wire run;
  wire cfg_narrow;
  wire [LENW-1:0] cfg_window;
  wire [KW-1:0] cfg_k;
  wire [HW-1:0] cfg_shift;
  wire advance;
  wire take;
  wire last;
  wire feed_valid;
  wire [R-1:0] rows_ready;
  wire [N*XW-1:0] rows_pair;
  wire net_valid;
  wire [N*XW-1:0] net_data;
  wire [N-1:0] net_sat;
  wire push;
  wire push_keep;
  wire out_pop;

  rsy_dd_tree_ctrl u_ctrl (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_start     (job_start),
    .job_active    (job_active),
    .job_invalid   (job_invalid),
    .job_stop      (job_stop),
    .job_c         (job_c),
    .job_k         (job_k),
    .job_tout      (job_tout),
    .job_narrow    (job_narrow),
    .job_shift     (job_shift),
    .rows_ready    (rows_ready),
    .net_valid     (net_valid),
    .out_pop       (out_pop),
    .out_stall     (tree_out_valid && !out_tree_ready),
    .run           (run),
    .cfg_narrow    (cfg_narrow),
    .cfg_window    (cfg_window),
    .cfg_k         (cfg_k),
    .cfg_shift     (cfg_shift),
    .advance       (advance),
    .take          (take),
    .last          (last),
    .feed_valid    (feed_valid),
    .push          (push),
    .push_keep     (push_keep),
    .tree_wait_ring(tree_wait_ring),
    .tree_wait_out (tree_wait_out)
  );

  // row readers
  genvar row;
  generate
    for (row = 0; row < R; row = row + 1) begin : g_reader
      rsy_dd_tree_reader u_reader (
        .clk         (clk),
        .rst_n       (rst_n),
        .job_start   (job_start),
        .run         (run),
        .cfg_narrow  (cfg_narrow),
        .cfg_window  (cfg_window),
        .stream_valid(fetch_stream_valid[row]),
        .stream_word (fetch_stream_word[row*BW+:BW]),
        .stream_lane (fetch_stream_lane[row*LW+:LW]),
        .fill_valid  (rtn_fill_valid && (rtn_fill_ring == row)),
        .fill_slot   (rtn_fill_slot),
        .ring_grant  (rtn_ring_grant[row]),
        .ring_data   (rtn_ring_data[row*DW+:DW]),
        .advance     (advance),
        .take        (take),
        .last        (last),
        .slot_free   (tree_slot_free[row]),
        .ring_read   (tree_ring_read[row]),
        .ring_addr   (tree_ring_addr[row*AW+:AW]),
        .ready       (rows_ready[row]),
        .pair        (rows_pair[row*2*XW+:2*XW])
      );
    end
  endgenerate

  // step stages, one adder level each
  genvar level;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_step
      wire [N*(XW+level-1)-1:0] in_data;
      wire in_valid;
      wire [N*(XW+level)-1:0] out_data;
      wire out_valid;

      if (level == 1) begin : g_first
        assign in_data = rows_pair;
        assign in_valid = feed_valid;
      end else begin : g_next
        assign in_data = g_step[level-1].out_data;
        assign in_valid = g_step[level-1].out_valid;
      end

      rsy_dd_tree_step #(
        .LEVEL(level)
      ) u_step (
        .clk      (clk),
        .rst_n    (rst_n),
        .job_start(job_start),
        .cfg_k    (cfg_k),
        .in_valid (in_valid),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_data (out_data)
      );
    end
  endgenerate

  rsy_dd_tree_round u_round (
    .clk      (clk),
    .rst_n    (rst_n),
    .job_start(job_start),
    .cfg_shift(cfg_shift),
    .in_valid (g_step[LEVELS].out_valid),
    .in_data  (g_step[LEVELS].out_data),
    .out_valid(net_valid),
    .out_data (net_data),
    .out_sat  (net_sat)
  );

  rsy_dd_tree_obuf u_obuf (
    .clk      (clk),
    .rst_n    (rst_n),
    .job_start(job_start),
    .run      (run),
    .push     (push),
    .push_keep(push_keep),
    .push_data(net_data),
    .push_sat (net_sat),
    .out_ready(out_tree_ready),
    .out_valid(tree_out_valid),
    .out_keep (tree_out_keep),
    .out_data (tree_out_data),
    .out_sat  (tree_out_sat),
    .pop      (out_pop)
  );

endmodule

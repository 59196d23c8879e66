module rsy_dd_out_w (
  clk,
  rst_n,
  wcmd_valid,
  wcmd_row,
  wcmd_pos,
  wcmd_last_beat,
  wcmd_room,
  aw_pending,
  read,
  read_row,
  read_pos,
  read_data,
  read_sat,
  rec_push,
  rec_data,
  rec_last,
  axi_wvalid,
  axi_wready,
  axi_wdata,
  axi_wstrb,
  axi_wlast,
  release_valid,
  release_row,
  release_pos,
  release_sat
);
  `include "rsy_dd_params.vh"

  localparam ROW_W = RSY_DD_ROW_W;
  localparam DW = RSY_DD_AXI_DW;
  localparam SW = RSY_DD_AXI_SW;
  localparam BW = RSY_DD_BURST_W;
  localparam POS_W = RSY_DD_BURST_W + 1;
  localparam CMD_W = ROW_W + POS_W + BW;
  localparam CMD_DEPTH = 8;
  localparam CMD_AW = 3;
  localparam [CMD_AW:0] CMD_ALMOST = CMD_DEPTH - 1;
  localparam SAT_W = RSY_DD_SAT_INC_W;
  localparam BEAT_W = DW + 2 + SAT_W + ROW_W + POS_W;
  localparam BEAT_DEPTH = 4;
  localparam BEAT_AW = 2;
  localparam [BEAT_AW:0] BEAT_ALMOST = BEAT_DEPTH - 1;

  input wire clk;
  input wire rst_n;
  input wire wcmd_valid;
  input wire [ROW_W-1:0] wcmd_row;
  input wire [POS_W-1:0] wcmd_pos;
  input wire [BW-1:0] wcmd_last_beat;
  output wire wcmd_room;
  input wire aw_pending;
  output wire read;
  output wire [ROW_W-1:0] read_row;
  output wire [POS_W-1:0] read_pos;
  input wire [DW-1:0] read_data;
  input wire [SAT_W-1:0] read_sat;
  input wire rec_push;
  input wire [DW-1:0] rec_data;
  input wire rec_last;
  output wire axi_wvalid;
  input wire axi_wready;
  output wire [DW-1:0] axi_wdata;
  output wire [SW-1:0] axi_wstrb;
  output wire axi_wlast;
  output wire release_valid;
  output wire [ROW_W-1:0] release_row;
  output wire [POS_W-1:0] release_pos;
  output wire [SAT_W-1:0] release_sat;

  reg [BW-1:0] beat_q;
  reg inflight_q;
  reg inflight_last_q;
  reg [ROW_W-1:0] inflight_row_q;
  reg [POS_W-1:0] inflight_pos_q;

  wire cmd_valid;
  wire cmd_in_ready;
  wire [CMD_W-1:0] cmd_data;
  wire [CMD_AW:0] cmd_count;
  wire [BW-1:0] cmd_last_beat;
  wire cmd_pop;
  wire burst_end;
  wire credit;
  wire beat_push;
  wire beat_in_ready;
  wire [BEAT_W-1:0] beat_in;
  wire [BEAT_W-1:0] beat_out;
  wire [BEAT_AW:0] beat_count;
  wire beat_record;
  wire accept;

  // bursts whose AW has been offered, in AW order
  rsy_fifo #(
    .WIDTH(CMD_W),
    .DEPTH(CMD_DEPTH),
    .AW   (CMD_AW)
  ) u_cmd (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (wcmd_valid),
    .in_ready (cmd_in_ready),
    .in_data  ({wcmd_row, wcmd_pos, wcmd_last_beat}),
    .out_valid(cmd_valid),
    .out_ready(cmd_pop),
    .out_data (cmd_data),
    .count    (cmd_count)
  );

  // room for a burst loaded now, behind one loaded earlier that may push in this cycle
  assign wcmd_room = cmd_in_ready && !(aw_pending && (cmd_count == CMD_ALMOST));

  assign read_row = cmd_data[CMD_W-1-:ROW_W];
  assign cmd_last_beat = cmd_data[BW-1:0];
  assign read_pos = cmd_data[BW+:POS_W] + {{(POS_W - BW) {1'b0}}, beat_q};

  // reads run ahead of W by the buffer latency, one beat a cycle
  assign credit = beat_in_ready && !(inflight_q && (beat_count == BEAT_ALMOST));
  assign read = cmd_valid && credit;
  assign burst_end = (beat_q == cmd_last_beat);
  assign cmd_pop = read && burst_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= {BW{1'b0}};
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= read;
      if (read) begin
        beat_q <= burst_end ? {BW{1'b0}} : beat_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (read) begin
      inflight_last_q <= burst_end;
      inflight_row_q  <= read_row;
      inflight_pos_q  <= read_pos;
    end
  end

  // the completion record only follows the last output beat, so the two never meet
  assign beat_push = inflight_q || rec_push;
  assign beat_in = rec_push ? {1'b1, rec_last, {(SAT_W + ROW_W + POS_W) {1'b0}}, rec_data} :
      {1'b0, inflight_last_q, read_sat, inflight_row_q, inflight_pos_q, read_data};

  rsy_fifo #(
    .WIDTH(BEAT_W),
    .DEPTH(BEAT_DEPTH),
    .AW   (BEAT_AW)
  ) u_beats (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (beat_push),
    .in_ready (beat_in_ready),
    .in_data  (beat_in),
    .out_valid(axi_wvalid),
    .out_ready(axi_wready),
    .out_data (beat_out),
    .count    (beat_count)
  );

  assign axi_wdata = beat_out[DW-1:0];
  assign axi_wstrb = {SW{1'b1}};
  assign axi_wlast = beat_out[BEAT_W-2];
  assign beat_record = beat_out[BEAT_W-1];

  // a slot is free once its beat has left on W
  assign accept = axi_wvalid && axi_wready;
  assign release_valid = accept && !beat_record;
  assign release_row = beat_out[DW+POS_W+:ROW_W];
  assign release_pos = beat_out[DW+:POS_W];
  assign release_sat = beat_out[DW+POS_W+ROW_W+:SAT_W];

endmodule

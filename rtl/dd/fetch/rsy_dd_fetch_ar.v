module rsy_dd_fetch_ar (
  clk,
  rst_n,
  axi_arvalid,
  axi_arready,
  axi_arid,
  axi_araddr,
  axi_arlen,
  axi_arsize,
  axi_arburst,
  job_desc_req,
  job_desc_addr_req,
  tab_req_valid,
  tab_req_addr,
  tab_req_len,
  tab_take,
  row_valid,
  row_beat,
  row_len,
  row_ring,
  row_slot,
  row_first,
  row_lane,
  row_take,
  tag_avail,
  tag_id,
  fetch_desc_ack,
  ar_desc_wait,
  fetch_tag_valid,
  fetch_tag_id,
  fetch_tag_ring,
  fetch_tag_slot,
  fetch_tag_word,
  fetch_stream_valid,
  fetch_stream_word,
  fetch_stream_lane
);
  `include "rsy_dd_params.vh"

  localparam R = RSY_DD_R;
  localparam RW = RSY_DD_ROW_W;
  localparam AW = RSY_DD_AXI_AW;
  localparam IDW = RSY_DD_AXI_IDW;
  localparam TW = RSY_DD_TAG_W;
  localparam BW = RSY_DD_BURST_W;
  localparam LW = RSY_DD_LANE_W;
  localparam SW = RSY_DD_SLOT_W;
  localparam BEAT_SHIFT = RSY_DD_LOG2_BEAT_S16 + 1;
  localparam BA_W = AW - BEAT_SHIFT;

  input wire clk;
  input wire rst_n;
  output reg axi_arvalid;
  input wire axi_arready;
  output reg [IDW-1:0] axi_arid;
  output reg [AW-1:0] axi_araddr;
  output reg [7:0] axi_arlen;
  output wire [2:0] axi_arsize;
  output wire [1:0] axi_arburst;
  input wire job_desc_req;
  input wire [AW-1:0] job_desc_addr_req;
  input wire tab_req_valid;
  input wire [AW-1:0] tab_req_addr;
  input wire [BW:0] tab_req_len;
  output wire tab_take;
  input wire row_valid;
  input wire [BA_W-1:0] row_beat;
  input wire [BW:0] row_len;
  input wire [RW-1:0] row_ring;
  input wire [SW-1:0] row_slot;
  input wire row_first;
  input wire [LW-1:0] row_lane;
  output wire row_take;
  input wire tag_avail;
  input wire [TW-1:0] tag_id;
  output wire fetch_desc_ack;
  output wire ar_desc_wait;
  output wire fetch_tag_valid;
  output wire [TW-1:0] fetch_tag_id;
  output wire [RW-1:0] fetch_tag_ring;
  output wire [SW-1:0] fetch_tag_slot;
  output wire [BW-1:0] fetch_tag_word;
  output reg [R-1:0] fetch_stream_valid;
  output wire [R*BW-1:0] fetch_stream_word;
  output wire [R*LW-1:0] fetch_stream_lane;

  reg desc_q;
  reg row_q;
  reg [RW-1:0] ring_q;
  reg [SW-1:0] slot_q;
  reg [BW-1:0] stream_word_q;
  reg [LW-1:0] stream_lane_q;

  wire ar_free;
  wire desc_load;
  wire [BW:0] len_m1_row;
  wire [BW:0] len_m1_table;

  // descriptor, then table, then row reads
  assign ar_free = !axi_arvalid || axi_arready;
  assign desc_load = ar_free && job_desc_req && !(axi_arvalid && desc_q);
  assign tab_take = ar_free && !desc_load && tab_req_valid;
  assign row_take = ar_free && !desc_load && !tab_req_valid && row_valid && tag_avail;

  assign len_m1_row = row_len - 1'b1;
  assign len_m1_table = tab_req_len - 1'b1;

  assign axi_arsize = RSY_DD_AXI_SIZE;
  assign axi_arburst = RSY_DD_BURST_INCR;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_arvalid <= 1'b0;
      axi_arid <= {IDW{1'b0}};
      axi_araddr <= {AW{1'b0}};
      axi_arlen <= 8'd0;
      desc_q <= 1'b0;
      row_q <= 1'b0;
      ring_q <= {RW{1'b0}};
      slot_q <= {SW{1'b0}};
    end else if (ar_free) begin
      axi_arvalid <= desc_load || tab_take || row_take;
      desc_q <= desc_load;
      row_q <= row_take;
      if (desc_load) begin
        axi_arid <= RSY_DD_DESC_ID;
        axi_araddr <= job_desc_addr_req;
        axi_arlen <= RSY_DD_DESC_BEATS[7:0] - 8'd1;
      end else if (tab_take) begin
        axi_arid <= RSY_DD_TABLE_ID;
        axi_araddr <= tab_req_addr;
        axi_arlen <= {{(7 - BW) {1'b0}}, len_m1_table};
      end else if (row_take) begin
        axi_arid <= {{(IDW - TW) {1'b0}}, tag_id};
        axi_araddr <= {row_beat, {BEAT_SHIFT{1'b0}}};
        axi_arlen <= {{(7 - BW) {1'b0}}, len_m1_row};
        ring_q <= row_ring;
        slot_q <= row_slot;
      end
    end
  end

  assign fetch_desc_ack = axi_arvalid && axi_arready && desc_q;
  assign ar_desc_wait = axi_arvalid && desc_q;
  assign fetch_tag_valid = axi_arvalid && axi_arready && row_q;
  assign fetch_tag_id = axi_arid[TW-1:0];
  assign fetch_tag_ring = ring_q;
  assign fetch_tag_slot = slot_q;
  assign fetch_tag_word = axi_araddr[RSY_DD_BLOCK_SHIFT-1:BEAT_SHIFT];

  // stream starts, shown in the cycle their first burst is first offered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_stream_valid <= {R{1'b0}};
      stream_word_q <= {BW{1'b0}};
      stream_lane_q <= {LW{1'b0}};
    end else begin
      fetch_stream_valid <= (row_take && row_first) ?
          ({{(R - 1) {1'b0}}, 1'b1} << row_ring) : {R{1'b0}};
      if (row_take && row_first) begin
        stream_word_q <= row_beat[BW-1:0];
        stream_lane_q <= row_lane;
      end
    end
  end

  assign fetch_stream_word = {R{stream_word_q}};
  assign fetch_stream_lane = {R{stream_lane_q}};

endmodule

module rsy_rtn (
  clk,
  rst_n,
  axi_rvalid,
  axi_rready,
  axi_rid,
  axi_rdata,
  axi_rresp,
  axi_rlast,
  pref_tag_valid,
  pref_tag_id,
  pref_tag_ring,
  pref_tag_slot,
  pref_tag_job,
  rtn_tag_free_valid,
  rtn_tag_free_id,
  rtn_land_valid,
  rtn_land_ring,
  rtn_land_slot,
  rtn_land_job,
  rtn_wr_valid,
  rtn_wr_pair,
  rtn_wr_bank,
  rtn_wr_addr,
  rtn_wr_data,
  rtn_desc_valid,
  rtn_desc_queue,
  rtn_desc_data,
  rtn_desc_last,
  rtn_desc_error,
  sched_slot_kill,
  rtn_fail_set,
  rtn_count_beat
);
  `include "rsy_params.vh"

  localparam TAGS = RSY_TAGS;
  localparam TW = RSY_TAG_W;
  localparam IDW = RSY_AXI_IDW;
  localparam DW = RSY_AXI_DW;
  localparam RDW = RSY_RAM_DW;
  localparam JS = RSY_JOB_SLOTS;
  localparam LW = RSY_LANE_W;
  localparam SW = RSY_SLOT_W;
  localparam PW = RSY_PAIR_W;
  localparam AW = RSY_RAM_AW;
  localparam BEAT_W = (RSY_BURST_BEATS > 4) ? 3 : 2;
  localparam WIDE = (DW == 2 * RDW);

  input wire clk;
  input wire rst_n;
  input wire axi_rvalid;
  output wire axi_rready;
  input wire [IDW-1:0] axi_rid;
  input wire [DW-1:0] axi_rdata;
  input wire [1:0] axi_rresp;
  input wire axi_rlast;
  input wire pref_tag_valid;
  input wire [TW-1:0] pref_tag_id;
  input wire [LW-1:0] pref_tag_ring;
  input wire [SW-1:0] pref_tag_slot;
  input wire pref_tag_job;
  output reg rtn_tag_free_valid;
  output reg [TW-1:0] rtn_tag_free_id;
  output reg rtn_land_valid;
  output reg [LW-1:0] rtn_land_ring;
  output reg [SW-1:0] rtn_land_slot;
  output reg rtn_land_job;
  output reg rtn_wr_valid;
  output reg [PW-1:0] rtn_wr_pair;
  output reg [1:0] rtn_wr_bank;
  output reg [AW-1:0] rtn_wr_addr;
  output wire [2*RDW-1:0] rtn_wr_data;
  output reg rtn_desc_valid;
  output reg [RSY_QW-1:0] rtn_desc_queue;
  output wire [DW-1:0] rtn_desc_data;
  output reg rtn_desc_last;
  output reg rtn_desc_error;
  input wire [JS-1:0] sched_slot_kill;
  output reg [JS-1:0] rtn_fail_set;
  output reg rtn_count_beat;

  reg rready_q;
  reg [TAGS-1:0] tag_live_q;
  reg [LW-1:0] tag_ring_q[0:TAGS-1];
  reg [SW-1:0] tag_slot_q[0:TAGS-1];
  reg [TAGS-1:0] tag_job_q;
  reg [BEAT_W-1:0] tag_beat_q[0:TAGS-1];
  reg beat_q;
  reg [IDW-1:0] rid_q;
  reg [1:0] rresp_q;
  reg rlast_q;
  reg [DW-1:0] rdata_q;
  reg [DW-1:0] data_q;

  wire beat;
  wire spectrum;
  wire [TW-1:0] tag;
  wire live;
  wire [LW-1:0] ring;
  wire [SW-1:0] slot;
  wire job;
  wire [BEAT_W-1:0] beat_index;
  wire error;
  wire upper;
  wire [PW-1:0] pair;
  wire write;
  wire [1:0] bank;
  wire [AW-SW-2:0] row;

  integer entry;

  // rready leaves reset one cycle late and then stays high
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign axi_rready = rready_q;

  // the beat is registered before the table is read, to keep the port away from the lookup
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q  <= 1'b0;
      rid_q   <= {IDW{1'b0}};
      rresp_q <= 2'b00;
      rlast_q <= 1'b0;
    end else begin
      beat_q  <= axi_rvalid && rready_q;
      rid_q   <= axi_rid;
      rresp_q <= axi_rresp;
      rlast_q <= axi_rlast;
    end
  end

  always @(posedge clk) begin
    if (axi_rvalid && rready_q) begin
      rdata_q <= axi_rdata;
    end
  end

  // tag lookup, where a beat of a tag that is not live only counts
  assign beat = beat_q;
  assign spectrum = (rid_q[IDW-1] == 1'b0);
  assign tag = rid_q[TW-1:0];
  assign live = tag_live_q[tag];
  assign ring = tag_ring_q[tag];
  assign slot = tag_slot_q[tag];
  assign job = tag_job_q[tag];
  assign beat_index = tag_beat_q[tag];
  assign error = rresp_q[1];
  assign write = beat && spectrum && live && !error && !sched_slot_kill[job];

  // ring r sits in pair r for r < H/2 and in pair H-1-r otherwise
  assign upper = ring[LW-1];
  assign pair = upper ? ~ring[PW-1:0] : ring[PW-1:0];

  // tag table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_live_q <= {TAGS{1'b0}};
      tag_job_q  <= {TAGS{1'b0}};
      for (entry = 0; entry < TAGS; entry = entry + 1) begin
        tag_ring_q[entry] <= {LW{1'b0}};
        tag_slot_q[entry] <= {SW{1'b0}};
        tag_beat_q[entry] <= {BEAT_W{1'b0}};
      end
    end else begin
      if (beat && spectrum) begin
        tag_beat_q[tag] <= beat_index + 1'b1;
        if (rlast_q) begin
          tag_live_q[tag] <= 1'b0;
        end
      end
      if (pref_tag_valid) begin
        tag_live_q[pref_tag_id] <= 1'b1;
        tag_ring_q[pref_tag_id] <= pref_tag_ring;
        tag_slot_q[pref_tag_id] <= pref_tag_slot;
        tag_job_q[pref_tag_id]  <= pref_tag_job;
        tag_beat_q[pref_tag_id] <= {BEAT_W{1'b0}};
      end
    end
  end

  // ring write, landing and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtn_wr_valid <= 1'b0;
      rtn_wr_pair <= {PW{1'b0}};
      rtn_wr_bank <= 2'b00;
      rtn_wr_addr <= {AW{1'b0}};
      rtn_land_valid <= 1'b0;
      rtn_land_ring <= {LW{1'b0}};
      rtn_land_slot <= {SW{1'b0}};
      rtn_land_job <= 1'b0;
      rtn_tag_free_valid <= 1'b0;
      rtn_tag_free_id <= {TW{1'b0}};
      rtn_fail_set <= {JS{1'b0}};
      rtn_desc_valid <= 1'b0;
      rtn_desc_queue <= {RSY_QW{1'b0}};
      rtn_desc_last <= 1'b0;
      rtn_desc_error <= 1'b0;
      rtn_count_beat <= 1'b0;
    end else begin
      rtn_wr_valid <= write;
      rtn_wr_pair <= pair;
      rtn_wr_bank <= bank;
      rtn_wr_addr <= {upper, slot, row};
      rtn_land_valid <= beat && spectrum && live && rlast_q;
      rtn_land_ring <= ring;
      rtn_land_slot <= slot;
      rtn_land_job <= job;
      rtn_tag_free_valid <= beat && spectrum && live && rlast_q;
      rtn_tag_free_id <= tag;
      rtn_fail_set <= (beat && spectrum && live && error) ?
          ({{(JS - 1) {1'b0}}, 1'b1} << job) : {JS{1'b0}};
      rtn_desc_valid <= beat && !spectrum;
      rtn_desc_queue <= rid_q[RSY_QW-1:0];
      rtn_desc_last <= rlast_q;
      rtn_desc_error <= (rresp_q != RSY_RESP_OKAY);
      rtn_count_beat <= beat;
    end
  end

  always @(posedge clk) begin
    if (beat) begin
      data_q <= rdata_q;
    end
  end

  assign rtn_desc_data = data_q;

  // a wide beat fills both banks, a narrow beat alternates between them
  generate
    if (WIDE) begin : g_wide
      assign bank = 2'b11;
      assign row = beat_index;
      assign rtn_wr_data = data_q;
    end else begin : g_narrow
      assign bank = beat_index[0] ? 2'b10 : 2'b01;
      assign row = beat_index[BEAT_W-1:1];
      assign rtn_wr_data = {data_q, data_q};
    end
  endgenerate

endmodule

module rsy_dd_rtn (
  clk,
  rst_n,
  axi_rvalid,
  axi_rready,
  axi_rid,
  axi_rdata,
  axi_rresp,
  axi_rlast,
  job_start,
  job_stop,
  fetch_tag_valid,
  fetch_tag_id,
  fetch_tag_ring,
  fetch_tag_slot,
  fetch_tag_word,
  tree_ring_read,
  tree_ring_addr,
  rtn_tag_free,
  rtn_tag_free_id,
  rtn_row_error,
  rtn_desc_valid,
  rtn_desc_data,
  rtn_desc_resp,
  rtn_desc_last,
  rtn_table_valid,
  rtn_table_data,
  rtn_table_resp,
  rtn_table_last,
  rtn_fill_valid,
  rtn_fill_ring,
  rtn_fill_slot,
  rtn_ring_grant,
  rtn_ring_data
);
  `include "rsy_dd_params.vh"

  localparam R = RSY_DD_R;
  localparam DW = RSY_DD_AXI_DW;
  localparam IDW = RSY_DD_AXI_IDW;
  localparam TAGS = RSY_DD_RD_TAGS;
  localparam TW = RSY_DD_TAG_W;
  localparam RW = RSY_DD_ROW_W;
  localparam SW = RSY_DD_SLOT_W;
  localparam BW = RSY_DD_BURST_W;
  localparam AW = RSY_DD_RING_AW;

  input wire clk;
  input wire rst_n;
  input wire axi_rvalid;
  output wire axi_rready;
  input wire [IDW-1:0] axi_rid;
  input wire [DW-1:0] axi_rdata;
  input wire [1:0] axi_rresp;
  input wire axi_rlast;
  // the unit keeps no per-job state: a tag's flags are set when its AR is accepted
  input wire job_start;
  input wire job_stop;
  input wire fetch_tag_valid;
  input wire [TW-1:0] fetch_tag_id;
  input wire [RW-1:0] fetch_tag_ring;
  input wire [SW-1:0] fetch_tag_slot;
  input wire [BW-1:0] fetch_tag_word;
  input wire [R-1:0] tree_ring_read;
  input wire [R*AW-1:0] tree_ring_addr;
  output wire rtn_tag_free;
  output wire [TW-1:0] rtn_tag_free_id;
  output wire rtn_row_error;
  output wire rtn_desc_valid;
  output wire [DW-1:0] rtn_desc_data;
  output wire [1:0] rtn_desc_resp;
  output wire rtn_desc_last;
  output wire rtn_table_valid;
  output wire [DW-1:0] rtn_table_data;
  output wire [1:0] rtn_table_resp;
  output wire rtn_table_last;
  output wire rtn_fill_valid;
  output wire [RW-1:0] rtn_fill_ring;
  output wire [SW-1:0] rtn_fill_slot;
  output wire [R-1:0] rtn_ring_grant;
  output wire [R*DW-1:0] rtn_ring_data;

  reg rready_q;

  // captured beat
  reg beat_row_q;
  reg beat_desc_q;
  reg beat_table_q;
  reg [TW-1:0] beat_tag_q;
  reg [1:0] beat_resp_q;
  reg beat_last_q;
  reg [DW-1:0] beat_data_q;

  // tag table
  reg [RW-1:0] tag_ring_q[0:TAGS-1];
  reg [SW-1:0] tag_slot_q[0:TAGS-1];
  reg [BW-1:0] tag_word_q[0:TAGS-1];
  reg [TAGS-1:0] tag_clean_q;
  reg [TAGS-1:0] tag_failed_q;

  // lookup
  wire [RW-1:0] ring;
  wire [SW-1:0] slot;
  wire [BW-1:0] word;
  wire clean;
  wire failed;
  wire error;
  wire write;

  // ring write and events
  reg [R-1:0] write_q;
  reg [AW-1:0] write_addr_q;
  reg [DW-1:0] data_q;
  reg fill_q;
  reg [RW-1:0] fill_ring_q;
  reg [SW-1:0] fill_slot_q;
  reg free_q;
  reg [TW-1:0] free_id_q;
  reg row_error_q;
  reg desc_q;
  reg table_q;
  reg [1:0] resp_q;
  reg last_q;

  integer entry;

  // ready
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign axi_rready = rready_q;

  // beat capture, with the id decoded on the way in
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_row_q   <= 1'b0;
      beat_desc_q  <= 1'b0;
      beat_table_q <= 1'b0;
      beat_tag_q   <= {TW{1'b0}};
      beat_resp_q  <= 2'b00;
      beat_last_q  <= 1'b0;
    end else begin
      beat_row_q   <= axi_rvalid && rready_q && !axi_rid[IDW-1];
      beat_desc_q  <= axi_rvalid && rready_q && (axi_rid == RSY_DD_DESC_ID);
      beat_table_q <= axi_rvalid && rready_q && (axi_rid == RSY_DD_TABLE_ID);
      beat_tag_q   <= axi_rid[TW-1:0];
      beat_resp_q  <= axi_rresp;
      beat_last_q  <= axi_rlast;
    end
  end

  always @(posedge clk) begin
    if (axi_rvalid && rready_q) begin
      beat_data_q <= axi_rdata;
    end
  end

  // tag lookup
  assign ring = tag_ring_q[beat_tag_q];
  assign slot = tag_slot_q[beat_tag_q];
  assign word = tag_word_q[beat_tag_q];
  assign clean = tag_clean_q[beat_tag_q];
  assign failed = tag_failed_q[beat_tag_q];
  assign error = beat_resp_q[1];
  assign write = beat_row_q && !error && clean && !job_stop;

  // Tag table. Each entry steps its own beat counter and flags when the captured
  // beat selects it, so the update path holds no lookup mux.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_clean_q  <= {TAGS{1'b0}};
      tag_failed_q <= {TAGS{1'b0}};
      for (entry = 0; entry < TAGS; entry = entry + 1) begin
        tag_ring_q[entry] <= {RW{1'b0}};
        tag_slot_q[entry] <= {SW{1'b0}};
        tag_word_q[entry] <= {BW{1'b0}};
      end
    end else begin
      for (entry = 0; entry < TAGS; entry = entry + 1) begin
        if (fetch_tag_valid && (fetch_tag_id == entry[TW-1:0])) begin
          tag_ring_q[entry]   <= fetch_tag_ring;
          tag_slot_q[entry]   <= fetch_tag_slot;
          tag_word_q[entry]   <= fetch_tag_word;
          tag_clean_q[entry]  <= 1'b1;
          tag_failed_q[entry] <= 1'b0;
        end else if (beat_row_q && (beat_tag_q == entry[TW-1:0])) begin
          tag_word_q[entry] <= tag_word_q[entry] + 1'b1;
          if (error || job_stop) begin
            tag_clean_q[entry] <= 1'b0;
          end
          if (error) begin
            tag_failed_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // ring write, fill, free and routed beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q      <= {R{1'b0}};
      write_addr_q <= {AW{1'b0}};
      fill_q       <= 1'b0;
      fill_ring_q  <= {RW{1'b0}};
      fill_slot_q  <= {SW{1'b0}};
      free_q       <= 1'b0;
      free_id_q    <= {TW{1'b0}};
      row_error_q  <= 1'b0;
      desc_q       <= 1'b0;
      table_q      <= 1'b0;
      resp_q       <= 2'b00;
      last_q       <= 1'b0;
    end else begin
      write_q      <= write ? ({{(R - 1) {1'b0}}, 1'b1} << ring) : {R{1'b0}};
      write_addr_q <= {slot, word};
      fill_q       <= write && beat_last_q;
      fill_ring_q  <= ring;
      fill_slot_q  <= slot;
      free_q       <= beat_row_q && beat_last_q;
      free_id_q    <= beat_tag_q;
      row_error_q  <= beat_row_q && error && !failed;
      desc_q       <= beat_desc_q;
      table_q      <= beat_table_q;
      resp_q       <= beat_resp_q;
      last_q       <= beat_last_q;
    end
  end

  always @(posedge clk) begin
    if (beat_row_q || beat_desc_q || beat_table_q) begin
      data_q <= beat_data_q;
    end
  end

  assign rtn_tag_free    = free_q;
  assign rtn_tag_free_id = free_id_q;
  assign rtn_row_error   = row_error_q;
  assign rtn_fill_valid  = fill_q && !job_stop;
  assign rtn_fill_ring   = fill_ring_q;
  assign rtn_fill_slot   = fill_slot_q;

  assign rtn_desc_valid  = desc_q;
  assign rtn_desc_data   = data_q;
  assign rtn_desc_resp   = resp_q;
  assign rtn_desc_last   = last_q;
  assign rtn_table_valid = table_q;
  assign rtn_table_data  = data_q;
  assign rtn_table_resp  = resp_q;
  assign rtn_table_last  = last_q;

  // rings, where a stop that rises between lookup and write still drops the write
  genvar row;
  generate
    for (row = 0; row < R; row = row + 1) begin : g_ring
      rsy_dd_rtn_ring u_ring (
        .clk       (clk),
        .write     (write_q[row] && !job_stop),
        .write_addr(write_addr_q),
        .write_data(data_q),
        .read      (tree_ring_read[row]),
        .read_addr (tree_ring_addr[row*AW+:AW]),
        .grant     (rtn_ring_grant[row]),
        .read_data (rtn_ring_data[row*DW+:DW])
      );
    end
  endgenerate

endmodule

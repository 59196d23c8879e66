module rsy_pref_tags (
  clk,
  rst_n,
  tag_alloc,
  tag_free_valid,
  tag_free_id,
  tag_avail,
  tag_id
);
  `include "rsy_params.vh"

  localparam TAGS = RSY_TAGS;
  localparam TW = RSY_TAG_W;

  input wire clk;
  input wire rst_n;
  input wire tag_alloc;
  input wire tag_free_valid;
  input wire [TW-1:0] tag_free_id;
  output reg tag_avail;
  output reg [TW-1:0] tag_id;

  reg [TAGS-1:0] busy_q;

  wire [TAGS-1:0] alloc_mask;
  wire [TAGS-1:0] free_mask;
  wire [TAGS-1:0] busy_next;
  wire [TAGS-1:0] busy_free;
  reg [TW-1:0] first_free;
  reg any_free;

  integer tag;

  assign alloc_mask = tag_alloc ? ({{(TAGS - 1) {1'b0}}, 1'b1} << tag_id) : {TAGS{1'b0}};
  assign free_mask  = tag_free_valid ? ({{(TAGS - 1) {1'b0}}, 1'b1} << tag_free_id) : {TAGS{1'b0}};
  assign busy_free  = busy_q & ~free_mask;
  assign busy_next  = busy_free | alloc_mask;

  // lowest free tag, found without this cycle's allocation to keep the grant out of the
  // encoder, so no tag is offered in the cycle after an allocation
  always @(*) begin
    first_free = {TW{1'b0}};
    any_free   = 1'b0;
    for (tag = TAGS - 1; tag >= 0; tag = tag - 1) begin
      if (!busy_free[tag]) begin
        first_free = tag[TW-1:0];
        any_free   = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {TAGS{1'b0}};
      tag_avail <= 1'b0;
      tag_id <= {TW{1'b0}};
    end else begin
      busy_q <= busy_next;
      tag_avail <= any_free && !tag_alloc;
      tag_id <= first_free;
    end
  end

endmodule

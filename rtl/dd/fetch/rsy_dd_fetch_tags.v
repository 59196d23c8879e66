module rsy_dd_fetch_tags (
  clk,
  rst_n,
  tag_alloc,
  tag_free,
  tag_free_id,
  tag_avail,
  tag_id,
  tag_all_free
);
  `include "rsy_dd_params.vh"

  localparam TAGS = RSY_DD_RD_TAGS;
  localparam TW = RSY_DD_TAG_W;

  input wire clk;
  input wire rst_n;
  input wire tag_alloc;
  input wire tag_free;
  input wire [TW-1:0] tag_free_id;
  output wire tag_avail;
  output wire [TW-1:0] tag_id;
  output wire tag_all_free;

  // free list, filled with every tag at reset
  reg [TW-1:0] list_q[0:TAGS-1];
  reg [TW-1:0] head_q;
  reg [TW-1:0] tail_q;
  reg [TW:0] count_q;

  wire pop;

  integer entry;

  assign pop = tag_alloc && tag_avail;
  assign tag_avail = (count_q != {(TW + 1) {1'b0}});
  assign tag_id = list_q[head_q];
  assign tag_all_free = (count_q == TAGS[TW:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < TAGS; entry = entry + 1) begin
        list_q[entry] <= entry[TW-1:0];
      end
      head_q  <= {TW{1'b0}};
      tail_q  <= {TW{1'b0}};
      count_q <= TAGS[TW:0];
    end else begin
      if (tag_free) begin
        list_q[tail_q] <= tag_free_id;
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      if (tag_free && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !tag_free) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

endmodule

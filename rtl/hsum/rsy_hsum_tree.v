module rsy_hsum_tree (
  clk,
  terms,
  sum
);
  parameter COUNT = 2;
  parameter IN_W = 16;
  parameter OUT_W = 21;

  input wire clk;
  input wire [COUNT*IN_W-1:0] terms;
  output wire [OUT_W-1:0] sum;

  // node n (1 .. COUNT-1) of a heap-ordered tree adds nodes 2n and 2n+1, and
  // nodes COUNT .. 2*COUNT-1 are the terms, so every tree level is one stage
  reg [(COUNT-1)*OUT_W-1:0] node_q;

  genvar node;
  generate
    for (node = 1; node < COUNT; node = node + 1) begin : g_node
      wire [OUT_W-1:0] left;
      wire [OUT_W-1:0] right;

      if (2 * node >= COUNT) begin : g_leaf
        assign left  = {{(OUT_W - IN_W) {1'b0}}, terms[(2*node-COUNT)*IN_W+:IN_W]};
        assign right = {{(OUT_W - IN_W) {1'b0}}, terms[(2*node+1-COUNT)*IN_W+:IN_W]};
      end else begin : g_inner
        assign left  = node_q[(2*node-1)*OUT_W+:OUT_W];
        assign right = node_q[(2*node)*OUT_W+:OUT_W];
      end

      always @(posedge clk) begin
        node_q[(node-1)*OUT_W+:OUT_W] <= left + right;
      end
    end
  endgenerate

  assign sum = node_q[OUT_W-1:0];

endmodule

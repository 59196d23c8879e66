module rsy_dd_fetch_arb (
  clk,
  rst_n,
  job_start,
  gen_req,
  gen_key,
  win_take,
  win_valid,
  win_ring
);
  `include "rsy_dd_params.vh"

  localparam R = RSY_DD_R;
  localparam RW = RSY_DD_ROW_W;
  localparam KW = 4;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire [R-1:0] gen_req;
  input wire [R*KW-1:0] gen_key;
  input wire win_take;
  output reg win_valid;
  output reg [RW-1:0] win_ring;

  wire [R-1:0] held;
  wire [R-1:0] leaf_req;
  wire win_drop;
  wire win_load;

  // the held winner is kept out of the tree until its grant has updated it
  assign held = win_valid ? ({{(R - 1) {1'b0}}, 1'b1} << win_ring) : {R{1'b0}};
  assign leaf_req = gen_req & ~held;

  // min tree in heap order: node n has children 2n and 2n+1, leaves are R to 2R-1
  genvar node;
  generate
    for (node = 1; node < 2 * R; node = node + 1) begin : g_node
      wire valid;
      wire [KW-1:0] key;
      wire [RW-1:0] index;

      if (node >= R) begin : g_leaf
        localparam integer LEAF = node - R;

        assign valid = leaf_req[LEAF];
        assign key   = gen_key[LEAF*KW+:KW];
        assign index = LEAF[RW-1:0];
      end else begin : g_pick
        wire right;

        // ties go to the lower ring
        assign right = g_node[2*node+1].valid &&
            (!g_node[2*node].valid || (g_node[2*node+1].key < g_node[2*node].key));
        assign valid = g_node[2*node].valid || g_node[2*node+1].valid;
        assign key = right ? g_node[2*node+1].key : g_node[2*node].key;
        assign index = right ? g_node[2*node+1].index : g_node[2*node].index;
      end
    end
  endgenerate

  // the winner's key is not kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [KW-1:0] best_key;
  /* verilator lint_on UNUSEDSIGNAL */

  assign best_key = g_node[1].key;

  // a winner whose request fell (stop) is dropped without a grant
  assign win_drop = win_valid && !gen_req[win_ring];
  assign win_load = !win_valid || win_take || win_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid <= 1'b0;
      win_ring  <= {RW{1'b0}};
    end else if (job_start) begin
      win_valid <= 1'b0;
    end else if (win_load) begin
      win_valid <= g_node[1].valid;
      win_ring  <= g_node[1].index;
    end
  end

endmodule

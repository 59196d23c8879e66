module rsy_pref_min (
  in_valid,
  in_key,
  in_index,
  out_valid,
  out_key,
  out_index
);
  parameter N = 32;
  parameter OUT = 8;
  parameter KW = 16;
  parameter IW = 5;

  input wire [N-1:0] in_valid;
  input wire [N*KW-1:0] in_key;
  input wire [N*IW-1:0] in_index;
  output wire [OUT-1:0] out_valid;
  output wire [OUT*KW-1:0] out_key;
  output wire [OUT*IW-1:0] out_index;

  // heap order: node i has children 2i and 2i+1, leaves are nodes N to 2N-1
  genvar node;
  generate
    for (node = OUT; node < 2 * N; node = node + 1) begin : g_node
      wire valid;
      wire [KW-1:0] key;
      wire [IW-1:0] index;

      if (node >= N) begin : g_leaf
        assign valid = in_valid[node-N];
        assign key   = in_key[(node-N)*KW+:KW];
        assign index = in_index[(node-N)*IW+:IW];
      end else begin : g_pick
        wire right;

        // ties go to the lower index
        assign right = g_node[2*node+1].valid &&
            (!g_node[2*node].valid || (g_node[2*node+1].key < g_node[2*node].key));
        assign valid = g_node[2*node].valid || g_node[2*node+1].valid;
        assign key = right ? g_node[2*node+1].key : g_node[2*node].key;
        assign index = right ? g_node[2*node+1].index : g_node[2*node].index;
      end

      if (node < 2 * OUT) begin : g_out
        assign out_valid[node-OUT] = valid;
        assign out_key[(node-OUT)*KW+:KW] = key;
        assign out_index[(node-OUT)*IW+:IW] = index;
      end
    end
  endgenerate

endmodule

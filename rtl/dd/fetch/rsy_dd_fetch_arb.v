module rsy_dd_fetch_arb (
  clk,
  rst_n,
  job_start,
  job_go,
  gen_req,
  gen_key,
  gen_beat,
  gen_len,
  gen_slot,
  gen_first,
  gen_lane,
  gen_grant,
  row_take,
  row_valid,
  row_beat,
  row_len,
  row_ring,
  row_slot,
  row_first,
  row_lane,
  arb_empty
);
  `include "rsy_dd_params.vh"

  localparam R = RSY_DD_R;
  localparam RW = RSY_DD_ROW_W;
  localparam KW = 4;
  localparam BEAT_SHIFT = RSY_DD_LOG2_BEAT_S16 + 1;
  localparam BA_W = RSY_DD_AXI_AW - BEAT_SHIFT;
  localparam BW = RSY_DD_BURST_W;
  localparam LW = RSY_DD_LANE_W;
  localparam SW = RSY_DD_SLOT_W;
  localparam ENTRY_W = RW + BA_W + BW + 1 + SW + 1 + LW;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire job_go;
  input wire [R-1:0] gen_req;
  input wire [R*KW-1:0] gen_key;
  input wire [R*BA_W-1:0] gen_beat;
  input wire [R*(BW+1)-1:0] gen_len;
  input wire [R*SW-1:0] gen_slot;
  input wire [R-1:0] gen_first;
  input wire [R*LW-1:0] gen_lane;
  output wire [R-1:0] gen_grant;
  input wire row_take;
  output wire row_valid;
  output wire [BA_W-1:0] row_beat;
  output wire [BW:0] row_len;
  output wire [RW-1:0] row_ring;
  output wire [SW-1:0] row_slot;
  output wire row_first;
  output wire [LW-1:0] row_lane;
  output wire arb_empty;

  // held winner
  reg win_valid;
  reg [RW-1:0] win_ring;
  reg [R-1:0] win_onehot;

  // granted bursts waiting for the AR channel
  reg [ENTRY_W-1:0] queue_q[0:1];
  reg wr_ptr_q;
  reg rd_ptr_q;
  reg [1:0] count_q;

  wire [R-1:0] held;
  wire [R-1:0] leaf_req;
  wire grant;
  wire win_load;
  wire queued;
  wire push;
  wire pop;
  wire [ENTRY_W-1:0] granted;
  wire [ENTRY_W-1:0] head;

  // the held winner is kept out of the tree until its grant has updated it
  assign held = win_valid ? win_onehot : {R{1'b0}};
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
  wire pick_valid;
  wire [RW-1:0] pick_ring;

  assign best_key = g_node[1].key;
  assign pick_valid = g_node[1].valid;
  assign pick_ring = g_node[1].index;

  // A held winner's request stands until its grant, because only the grant
  // changes its ring, so the grant is made from registers alone and never
  // waits on the AR channel. Two queue entries keep one grant a cycle.
  assign grant = win_valid && job_go && (count_q != 2'd2);
  assign gen_grant = grant ? win_onehot : {R{1'b0}};
  assign win_load = !win_valid || grant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid  <= 1'b0;
      win_ring   <= {RW{1'b0}};
      win_onehot <= {R{1'b0}};
    end else if (job_start || !job_go) begin
      win_valid <= 1'b0;
    end else if (win_load) begin
      win_valid  <= pick_valid;
      win_ring   <= pick_ring;
      win_onehot <= {{(R - 1) {1'b0}}, 1'b1} << pick_ring;
    end
  end

  // a grant goes straight to the AR when nothing waits, else into the queue
  assign granted = {
    win_ring,
    gen_beat[win_ring*BA_W+:BA_W],
    gen_len[win_ring*(BW+1)+:BW+1],
    gen_slot[win_ring*SW+:SW],
    gen_first[win_ring],
    gen_lane[win_ring*LW+:LW]
  };
  assign queued = (count_q != 2'd0);
  assign head = queued ? queue_q[rd_ptr_q] : granted;
  assign push = grant && (queued || !row_take);
  assign pop = queued && row_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= 1'b0;
      rd_ptr_q <= 1'b0;
      count_q  <= 2'd0;
    end else if (job_start || !job_go) begin
      wr_ptr_q <= 1'b0;
      rd_ptr_q <= 1'b0;
      count_q  <= 2'd0;
    end else begin
      if (push) begin
        wr_ptr_q <= !wr_ptr_q;
      end
      if (pop) begin
        rd_ptr_q <= !rd_ptr_q;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      queue_q[wr_ptr_q] <= granted;
    end
  end

  assign row_valid = queued || grant;
  assign {row_ring, row_beat, row_len, row_slot, row_first, row_lane} = head;
  assign arb_empty = !queued && !win_valid;

endmodule

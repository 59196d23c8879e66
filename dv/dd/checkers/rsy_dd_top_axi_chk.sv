module rsy_dd_top_axi_chk #(
  parameter int DW = 512,
  parameter int SW = 64,
  parameter int BEAT_BYTES = 64,
  parameter bit [2:0] SIZE = 3'd6,
  parameter int RD_TAGS = 64,
  parameter int WR_OUTSTANDING = 64,
  parameter int DESC_BEATS = 1
) (
  input logic clk,
  input logic rst_n,
  input logic rst_sync_n,
  input logic axi_arvalid,
  input logic axi_arready,
  input logic [6:0] axi_arid,
  input logic [39:0] axi_araddr,
  input logic [7:0] axi_arlen,
  input logic [2:0] axi_arsize,
  input logic [1:0] axi_arburst,
  input logic axi_rvalid,
  input logic axi_rready,
  input logic [6:0] axi_rid,
  input logic axi_rlast,
  input logic axi_awvalid,
  input logic axi_awready,
  input logic [6:0] axi_awid,
  input logic [39:0] axi_awaddr,
  input logic [7:0] axi_awlen,
  input logic [2:0] axi_awsize,
  input logic [1:0] axi_awburst,
  input logic axi_wvalid,
  input logic axi_wready,
  input logic [DW-1:0] axi_wdata,
  input logic [SW-1:0] axi_wstrb,
  input logic axi_wlast,
  input logic axi_bvalid,
  input logic axi_bready,
  input logic [6:0] axi_bid,
  input logic apb_psel,
  input logic apb_penable,
  input logic apb_pwrite,
  input logic [15:0] apb_paddr,
  input logic [31:0] apb_pwdata,
  input logic apb_pready,
  input logic apb_pslverr,
  input logic irq
);
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int BLOCK_BYTES = 512;
  localparam int AW_DEPTH = 2 * WR_OUTSTANDING;
  localparam int AW_PTR_W = $clog2(AW_DEPTH);
  localparam bit [6:0] DESC_ID = 7'd64;
  localparam bit [6:0] TABLE_ID = 7'd65;
  localparam bit [1:0] INCR = 2'b01;
  localparam bit [15:0] CTRL_ADDR = 16'h0008;
  localparam int AR_BITS = 7 + 40 + 8 + 3 + 2;
  localparam int W_BITS = DW + SW + 1;

  wire checked = rst_sync_n;
  wire ar_fire = axi_arvalid && axi_arready;
  wire r_fire = axi_rvalid && axi_rready;
  wire aw_fire = axi_awvalid && axi_awready;
  wire w_fire = axi_wvalid && axi_wready;
  wire b_fire = axi_bvalid && axi_bready;
  wire ar_row = axi_arid < 7'(RD_TAGS);
  wire r_row = axi_rid < 7'(RD_TAGS);
  wire [AR_BITS-1:0] ar_payload = {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst};
  wire [AR_BITS-1:0] aw_payload = {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst};
  wire [W_BITS-1:0] w_payload = {axi_wdata, axi_wstrb, axi_wlast};

  // reset release as the specification gives it
  logic started_q = 1'b0;
  logic [1:0] sync_model_q;
  logic released_q;

  always @(posedge clk) started_q <= 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_model_q <= 2'b00;
    else sync_model_q <= {sync_model_q[0], 1'b1};
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) released_q <= 1'b0;
    else released_q <= 1'b1;
  end

  // held payloads
  logic ar_wait_q;
  logic aw_wait_q;
  logic w_wait_q;
  logic [AR_BITS-1:0] ar_payload_q;
  logic [AR_BITS-1:0] aw_payload_q;
  logic [W_BITS-1:0] w_payload_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ar_wait_q <= 1'b0;
      aw_wait_q <= 1'b0;
      w_wait_q  <= 1'b0;
    end else begin
      ar_wait_q <= axi_arvalid && !axi_arready;
      aw_wait_q <= axi_awvalid && !axi_awready;
      w_wait_q  <= axi_wvalid && !axi_wready;
    end
  end

  always_ff @(posedge clk) begin
    ar_payload_q <= ar_payload;
    aw_payload_q <= aw_payload;
    w_payload_q  <= w_payload;
  end

  wire aw_first = axi_awvalid && !aw_wait_q;

  // first CTRL.ENABLE write and APB wait states
  logic enabled_q;
  logic apb_waited_q;
  logic apb_fresh_q;
  wire apb_access = apb_psel && apb_penable;
  wire enable_write = apb_access && apb_pready && apb_pwrite && !apb_pslverr
      && apb_paddr[15:2] == CTRL_ADDR[15:2] && apb_pwdata[0];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      enabled_q <= 1'b0;
      apb_waited_q <= 1'b0;
      apb_fresh_q <= 1'b1;
    end else begin
      if (enable_write) enabled_q <= 1'b1;
      // an access open at the release has a second wait state
      apb_waited_q <= apb_access && !apb_pready && !apb_fresh_q;
      apb_fresh_q <= 1'b0;
    end
  end

  // reads outstanding by ID
  logic [RD_TAGS-1:0] row_live_q;
  logic desc_live_q;
  logic [7:0] table_live_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      row_live_q <= '0;
      desc_live_q <= 1'b0;
      table_live_q <= '0;
    end else begin
      if (r_fire && axi_rlast && r_row) row_live_q[axi_rid[$clog2(RD_TAGS)-1:0]] <= 1'b0;
      if (ar_fire && ar_row) row_live_q[axi_arid[$clog2(RD_TAGS)-1:0]] <= 1'b1;
      if (ar_fire && axi_arid == DESC_ID) desc_live_q <= 1'b1;
      else if (r_fire && axi_rlast && axi_rid == DESC_ID) desc_live_q <= 1'b0;
      table_live_q <= table_live_q + 8'(ar_fire && axi_arid == TABLE_ID)
          - 8'(r_fire && axi_rlast && axi_rid == TABLE_ID);
    end
  end

  // writes outstanding, and burst lengths in AW order for the W channel
  logic [7:0] wr_live_q;
  logic [7:0] aw_len_q[AW_DEPTH];
  logic [AW_PTR_W-1:0] aw_head_q;
  logic [AW_PTR_W:0] aw_count_q;
  logic [7:0] w_beat_q;
  wire aw_empty = aw_count_q == '0;
  wire [7:0] head_len = aw_empty ? axi_awlen : aw_len_q[aw_head_q];
  wire burst_done = w_fire && axi_wlast;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      wr_live_q <= '0;
      aw_head_q <= '0;
      aw_count_q <= '0;
      w_beat_q <= '0;
    end else begin
      wr_live_q <= wr_live_q + 8'(aw_fire) - 8'(b_fire);
      if (aw_first) aw_len_q[AW_PTR_W'(aw_head_q+aw_count_q)] <= axi_awlen;
      aw_count_q <= aw_count_q + (AW_PTR_W + 1)'(aw_first) - (AW_PTR_W + 1)'(burst_done);
      if (burst_done) aw_head_q <= aw_head_q + 1'b1;
      if (burst_done) w_beat_q <= '0;
      else if (w_fire) w_beat_q <= w_beat_q + 1'b1;
    end
  end

  // reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !started_q || rst_sync_n || !(axi_arvalid || axi_awvalid
      || axi_wvalid || axi_rready || axi_bready || irq || apb_pready));

  a_sync_release :
  assert property (@(posedge clk) !started_q || rst_sync_n == sync_model_q[1]);

  a_known :
  assert property (@(posedge clk) !started_q || !$isunknown(
      {axi_arvalid, axi_awvalid, axi_wvalid, axi_rready, axi_bready, apb_pready, irq}
  ));

  a_rready_high :
  assert property (@(posedge clk) !checked || !released_q || axi_rready);

  a_bready_high :
  assert property (@(posedge clk) !checked || !released_q || axi_bready);

  a_enable_first :
  assert property (@(posedge clk) !checked || enabled_q || !(axi_arvalid || axi_awvalid
      || axi_wvalid));

  // handshakes hold until ready
  a_ar_hold :
  assert property (@(posedge clk) !checked || !ar_wait_q || axi_arvalid && ar_payload == ar_payload_q);

  a_aw_hold :
  assert property (@(posedge clk) !checked || !aw_wait_q || axi_awvalid && aw_payload == aw_payload_q);

  a_w_hold :
  assert property (@(posedge clk) !checked || !w_wait_q || axi_wvalid && w_payload == w_payload_q);

  a_ar_known :
  assert property (@(posedge clk) !checked || !axi_arvalid || !$isunknown(ar_payload));

  a_aw_known :
  assert property (@(posedge clk) !checked || !axi_awvalid || !$isunknown(aw_payload));

  a_w_known :
  assert property (@(posedge clk) !checked || !axi_wvalid || !$isunknown(w_payload));

  // burst shapes
  a_ar_incr :
  assert property (@(posedge clk) !checked || !axi_arvalid || axi_arburst == INCR
      && axi_arsize == SIZE);

  a_ar_block :
  assert property (@(posedge clk) !checked || !axi_arvalid || axi_araddr[BEAT_SHIFT-1:0] == '0
      && int'(axi_araddr[8:0]) + (int'(axi_arlen) + 1) * BEAT_BYTES <= BLOCK_BYTES);

  a_ar_id :
  assert property (@(posedge clk) !checked || !axi_arvalid || ar_row || axi_arid == DESC_ID
      || axi_arid == TABLE_ID);

  a_desc_shape :
  assert property (@(posedge clk) !checked || !axi_arvalid || axi_arid != DESC_ID
      || axi_araddr[5:0] == 6'd0 && int'(axi_arlen) == DESC_BEATS - 1);

  a_aw_incr :
  assert property (@(posedge clk) !checked || !axi_awvalid || axi_awburst == INCR
      && axi_awsize == SIZE && axi_awid == 7'd0);

  a_aw_block :
  assert property (@(posedge clk) !checked || !axi_awvalid || axi_awaddr[BEAT_SHIFT-1:0] == '0
      && int'(axi_awaddr[8:0]) + (int'(axi_awlen) + 1) * BEAT_BYTES <= BLOCK_BYTES);

  a_w_strobes :
  assert property (@(posedge clk) !checked || !axi_wvalid || &axi_wstrb);

  // W beats follow AW order
  a_w_after_aw :
  assert property (@(posedge clk) !checked || !axi_wvalid || !aw_empty || aw_first);

  a_w_last :
  assert property (@(posedge clk) !checked || !axi_wvalid || axi_wlast == (w_beat_q == head_len));

  // outstanding limits
  a_row_id_free :
  assert property (@(posedge clk) !checked || !(ar_fire && ar_row)
      || !row_live_q[axi_arid[$clog2(RD_TAGS)-1:0]]);

  a_desc_single :
  assert property (@(posedge clk) !checked || !(ar_fire && axi_arid == DESC_ID) || !desc_live_q);

  a_write_limit :
  assert property (@(posedge clk) !checked || !aw_fire
      || int'(wr_live_q) - int'(b_fire) < WR_OUTSTANDING);

  // the memory answers only what was asked
  a_r_outstanding :
  assert property (@(posedge clk) !checked || !r_fire
      || (r_row ? row_live_q[axi_rid[$clog2(RD_TAGS)-1:0]]
      : axi_rid == DESC_ID ? desc_live_q : axi_rid == TABLE_ID && table_live_q != '0));

  a_b_outstanding :
  assert property (@(posedge clk) !checked || !b_fire || wr_live_q != '0 && axi_bid == 7'd0);

  // one wait state on every APB access, two on one open at the release
  a_apb_wait :
  assert property (@(posedge clk) !checked || !apb_access || apb_pready == apb_waited_q);
endmodule

bind rsy_dd_top rsy_dd_top_axi_chk #(
  .DW            (RSY_DD_AXI_DW),
  .SW            (RSY_DD_AXI_SW),
  .BEAT_BYTES    (RSY_DD_BEAT_BYTES),
  .SIZE          (RSY_DD_AXI_SIZE),
  .RD_TAGS       (RSY_DD_RD_TAGS),
  .WR_OUTSTANDING(RSY_DD_WR_OUTSTANDING),
  .DESC_BEATS    (RSY_DD_DESC_BEATS)
) u_axi_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .rst_sync_n (rst_sync_n),
  .axi_arvalid(axi_arvalid),
  .axi_arready(axi_arready),
  .axi_arid   (axi_arid),
  .axi_araddr (axi_araddr),
  .axi_arlen  (axi_arlen),
  .axi_arsize (axi_arsize),
  .axi_arburst(axi_arburst),
  .axi_rvalid (axi_rvalid),
  .axi_rready (axi_rready),
  .axi_rid    (axi_rid),
  .axi_rlast  (axi_rlast),
  .axi_awvalid(axi_awvalid),
  .axi_awready(axi_awready),
  .axi_awid   (axi_awid),
  .axi_awaddr (axi_awaddr),
  .axi_awlen  (axi_awlen),
  .axi_awsize (axi_awsize),
  .axi_awburst(axi_awburst),
  .axi_wvalid (axi_wvalid),
  .axi_wready (axi_wready),
  .axi_wdata  (axi_wdata),
  .axi_wstrb  (axi_wstrb),
  .axi_wlast  (axi_wlast),
  .axi_bvalid (axi_bvalid),
  .axi_bready (axi_bready),
  .axi_bid    (axi_bid),
  .apb_psel   (apb_psel),
  .apb_penable(apb_penable),
  .apb_pwrite (apb_pwrite),
  .apb_paddr  (apb_paddr),
  .apb_pwdata (apb_pwdata),
  .apb_pready (apb_pready),
  .apb_pslverr(apb_pslverr),
  .irq        (irq)
);

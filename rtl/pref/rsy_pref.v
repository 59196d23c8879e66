module rsy_pref (
  clk,
  rst_n,
  sched_disp_valid,
  sched_disp_slot,
  sched_slot_valid,
  sched_slot_nbins,
  sched_slot_addr,
  sched_slot_kill,
  sched_ar_valid,
  sched_ar_id,
  sched_ar_addr,
  sched_ar_len,
  pref_sched_ar_ready,
  axi_arvalid,
  axi_arready,
  axi_arid,
  axi_araddr,
  axi_arlen,
  axi_arsize,
  axi_arburst,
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
  lkp_rd_valid,
  lkp_rd_word,
  pref_rd_grant,
  pref_rd_dvalid,
  pref_rd_data,
  pref_ring_alloc,
  pref_ring_landed,
  pref_ring_first,
  pref_ring_rdptr,
  lkp_ring_release,
  pref_job_idle,
  pref_count_burst
);
  `include "rsy_params.vh"

  localparam SLOT_BINS_LOG2 = 7;
  localparam TL_W = RSY_NBINS_W + 2;
  localparam BI_W = RSY_NBINS_W - SLOT_BINS_LOG2;
  localparam H = RSY_H;
  localparam JS = RSY_JOB_SLOTS;
  localparam AW = RSY_AXI_AW;
  localparam IDW = RSY_AXI_IDW;
  localparam LW = RSY_LANE_W;
  localparam SW = RSY_SLOT_W;
  localparam SLOTS = RSY_RING_SLOTS;
  localparam OW = RSY_TAG_W + 1;

  input wire clk;
  input wire rst_n;
  input wire sched_disp_valid;
  input wire sched_disp_slot;
  input wire [JS-1:0] sched_slot_valid;
  input wire [JS*RSY_NBINS_W-1:0] sched_slot_nbins;
  input wire [JS*AW-1:0] sched_slot_addr;
  input wire [JS-1:0] sched_slot_kill;
  input wire sched_ar_valid;
  input wire [IDW-1:0] sched_ar_id;
  input wire [AW-1:0] sched_ar_addr;
  input wire [7:0] sched_ar_len;
  output wire pref_sched_ar_ready;
  output wire axi_arvalid;
  input wire axi_arready;
  output wire [IDW-1:0] axi_arid;
  output wire [AW-1:0] axi_araddr;
  output wire [7:0] axi_arlen;
  output wire [2:0] axi_arsize;
  output wire [1:0] axi_arburst;
  output wire pref_tag_valid;
  output wire [RSY_TAG_W-1:0] pref_tag_id;
  output wire [LW-1:0] pref_tag_ring;
  output wire [SW-1:0] pref_tag_slot;
  output wire pref_tag_job;
  input wire rtn_tag_free_valid;
  input wire [RSY_TAG_W-1:0] rtn_tag_free_id;
  input wire rtn_land_valid;
  input wire [LW-1:0] rtn_land_ring;
  input wire [SW-1:0] rtn_land_slot;
  input wire rtn_land_job;
  input wire rtn_wr_valid;
  input wire [RSY_PAIR_W-1:0] rtn_wr_pair;
  input wire [1:0] rtn_wr_bank;
  input wire [RSY_RAM_AW-1:0] rtn_wr_addr;
  input wire [2*RSY_RAM_DW-1:0] rtn_wr_data;
  input wire [H-1:0] lkp_rd_valid;
  input wire [H*RSY_RING_WORD_W-1:0] lkp_rd_word;
  output wire [H-1:0] pref_rd_grant;
  output wire [H-1:0] pref_rd_dvalid;
  output wire [H*RSY_RAM_DW-1:0] pref_rd_data;
  output wire [H*SLOTS-1:0] pref_ring_alloc;
  output wire [H*SLOTS-1:0] pref_ring_landed;
  output wire [H*SLOTS-1:0] pref_ring_first;
  output wire [H*SW-1:0] pref_ring_rdptr;
  input wire [H-1:0] lkp_ring_release;
  output wire [JS-1:0] pref_job_idle;
  output wire pref_count_burst;

  // job setup
  wire [JS-1:0] setup_ready;
  wire [JS*TL_W-1:0] setup_start;
  wire setup_valid;
  wire setup_slot;
  wire [LW-1:0] setup_lane;
  wire [BI_W-1:0] setup_last_burst;
  wire [7:0] setup_last_len;

  // generators
  wire [H-1:0] gen_grant;
  wire [H-1:0] gen_req;
  wire [H*TL_W-1:0] gen_horizon;
  wire [H*AW-1:0] gen_addr;
  wire [H*8-1:0] gen_len;
  wire [H-1:0] gen_job;
  wire [H*SW-1:0] gen_wrptr;
  wire [H*JS-1:0] gen_done;

  // arbiter and tags
  wire arb_launch;
  wire arb_take;
  wire arb_busy;
  wire win_valid;
  wire win_any;
  wire [LW-1:0] win_index;
  wire win_ready;
  wire win_job;
  wire tag_avail;
  wire [RSY_TAG_W-1:0] tag_id;
  wire ar_open;
  wire win_req;
  wire grant;
  wire drop;
  reg [TL_W-1:0] base_q;

  // read address register
  reg arvalid_q;
  reg [IDW-1:0] arid_q;
  reg [AW-1:0] araddr_q;
  reg [7:0] arlen_q;
  reg spectrum_q;
  reg [LW-1:0] ring_q;
  reg [SW-1:0] slot_q;
  reg job_q;

  // job accounting
  reg [OW-1:0] outstanding_q[0:JS-1];
  reg [JS-1:0] idle_q;

  rsy_pref_setup u_setup (
    .clk             (clk),
    .rst_n           (rst_n),
    .sched_disp_valid(sched_disp_valid),
    .sched_disp_slot (sched_disp_slot),
    .sched_slot_nbins(sched_slot_nbins),
    .setup_ready     (setup_ready),
    .setup_start     (setup_start),
    .setup_valid     (setup_valid),
    .setup_slot      (setup_slot),
    .setup_lane      (setup_lane),
    .setup_last_burst(setup_last_burst),
    .setup_last_len  (setup_last_len)
  );

  genvar lane;
  generate
    for (lane = 0; lane < H; lane = lane + 1) begin : g_gen
      wire land_here;

      assign land_here = rtn_land_valid && (rtn_land_ring == lane[LW-1:0]);

      rsy_pref_gen #(
        .LANE(lane)
      ) u_gen (
        .clk             (clk),
        .rst_n           (rst_n),
        .sched_disp_valid(sched_disp_valid),
        .sched_disp_slot (sched_disp_slot),
        .sched_slot_valid(sched_slot_valid),
        .sched_slot_nbins(sched_slot_nbins),
        .sched_slot_addr (sched_slot_addr),
        .sched_slot_kill (sched_slot_kill),
        .setup_ready     (setup_ready),
        .setup_start     (setup_start),
        .setup_valid     (setup_valid),
        .setup_slot      (setup_slot),
        .setup_lane      (setup_lane),
        .setup_last_burst(setup_last_burst),
        .setup_last_len  (setup_last_len),
        .gen_grant       (gen_grant[lane]),
        .land_valid      (land_here),
        .land_slot       (rtn_land_slot),
        .lkp_ring_release(lkp_ring_release[lane]),
        .gen_req         (gen_req[lane]),
        .gen_horizon     (gen_horizon[lane*TL_W+:TL_W]),
        .gen_addr        (gen_addr[lane*AW+:AW]),
        .gen_len         (gen_len[lane*8+:8]),
        .gen_job         (gen_job[lane]),
        .gen_wrptr       (gen_wrptr[lane*SW+:SW]),
        .gen_done        (gen_done[lane*JS+:JS]),
        .ring_alloc      (pref_ring_alloc[lane*SLOTS+:SLOTS]),
        .ring_landed     (pref_ring_landed[lane*SLOTS+:SLOTS]),
        .ring_first      (pref_ring_first[lane*SLOTS+:SLOTS]),
        .ring_rdptr      (pref_ring_rdptr[lane*SW+:SW])
      );
    end
  endgenerate

  // one arbitration at a time, each one sees the state left by the previous grant
  assign arb_launch = !arb_busy;

  // the register is loaded only when empty, which keeps arready out of the grant path
  assign ar_open = !arvalid_q;
  assign win_req = win_valid && win_any && win_ready && !sched_slot_kill[win_job];
  assign grant = win_req && ar_open && !sched_ar_valid && tag_avail;
  assign drop = win_valid && !win_req;
  assign arb_take = grant || drop;
  assign gen_grant = grant ? ({{(H - 1) {1'b0}}, 1'b1} << win_index) : {H{1'b0}};

  rsy_pref_arb u_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .arb_launch (arb_launch),
    .arb_take   (arb_take),
    .gen_req    (gen_req),
    .gen_job    (gen_job),
    .gen_horizon(gen_horizon),
    .arb_base   (base_q),
    .arb_busy   (arb_busy),
    .win_valid  (win_valid),
    .win_any    (win_any),
    .win_index  (win_index),
    .win_ready  (win_ready),
    .win_job    (win_job)
  );

  rsy_pref_tags u_tags (
    .clk           (clk),
    .rst_n         (rst_n),
    .tag_alloc     (grant),
    .tag_free_valid(rtn_tag_free_valid),
    .tag_free_id   (rtn_tag_free_id),
    .tag_avail     (tag_avail),
    .tag_id        (tag_id)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= {TL_W{1'b0}};
    end else if (grant) begin
      base_q <= gen_horizon[win_index*TL_W+:TL_W];
    end
  end

  // read address channel, descriptor reads first
  assign pref_sched_ar_ready = ar_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid_q <= 1'b0;
      arid_q <= {IDW{1'b0}};
      araddr_q <= {AW{1'b0}};
      arlen_q <= 8'd0;
      spectrum_q <= 1'b0;
      ring_q <= {LW{1'b0}};
      slot_q <= {SW{1'b0}};
      job_q <= 1'b0;
    end else if (!ar_open) begin
      if (axi_arready) begin
        arvalid_q <= 1'b0;
      end
    end else begin
      arvalid_q <= sched_ar_valid || grant;
      if (sched_ar_valid) begin
        arid_q <= sched_ar_id;
        araddr_q <= sched_ar_addr;
        arlen_q <= sched_ar_len;
        spectrum_q <= 1'b0;
      end else if (grant) begin
        arid_q <= {1'b0, tag_id};
        araddr_q <= gen_addr[win_index*AW+:AW];
        arlen_q <= gen_len[win_index*8+:8];
        spectrum_q <= 1'b1;
        ring_q <= win_index;
        slot_q <= gen_wrptr[win_index*SW+:SW];
        job_q <= gen_job[win_index];
      end
    end
  end

  assign axi_arvalid = arvalid_q;
  assign axi_arid = arid_q;
  assign axi_araddr = araddr_q;
  assign axi_arlen = arlen_q;
  assign axi_arsize = RSY_AXI_SIZE;
  assign axi_arburst = RSY_BURST_INCR;

  assign pref_tag_valid = arvalid_q && axi_arready && spectrum_q;
  assign pref_tag_id = arid_q[RSY_TAG_W-1:0];
  assign pref_tag_ring = ring_q;
  assign pref_tag_slot = slot_q;
  assign pref_tag_job = job_q;
  assign pref_count_burst = pref_tag_valid;

  // bursts in flight per job slot, from grant to landing
  genvar slot;
  generate
    for (slot = 0; slot < JS; slot = slot + 1) begin : g_job
      wire add;
      wire sub;
      wire all_done;
      wire [H-1:0] lane_done;

      for (lane = 0; lane < H; lane = lane + 1) begin : g_lane
        assign lane_done[lane] = gen_done[lane*JS+slot];
      end

      assign add = grant && (win_job == slot);
      assign sub = rtn_land_valid && (rtn_land_job == slot);
      assign all_done = &lane_done;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          outstanding_q[slot] <= {OW{1'b0}};
          idle_q[slot] <= 1'b1;
        end else begin
          if (add && !sub) begin
            outstanding_q[slot] <= outstanding_q[slot] + 1'b1;
          end else if (sub && !add) begin
            outstanding_q[slot] <= outstanding_q[slot] - 1'b1;
          end
          if (sched_disp_valid && (sched_disp_slot == slot)) begin
            idle_q[slot] <= 1'b0;
          end else begin
            idle_q[slot] <= !sched_slot_valid[slot] ||
                (all_done && (outstanding_q[slot] == {OW{1'b0}}) && !add);
          end
        end
      end
    end
  endgenerate

  // a slot is busy from its dispatch cycle on, before the registered flag has seen it
  assign pref_job_idle = idle_q & ~({{(JS - 1) {1'b0}}, sched_disp_valid} << sched_disp_slot);

  rsy_pref_ram u_ram (
    .clk           (clk),
    .rst_n         (rst_n),
    .rtn_wr_valid  (rtn_wr_valid),
    .rtn_wr_pair   (rtn_wr_pair),
    .rtn_wr_bank   (rtn_wr_bank),
    .rtn_wr_addr   (rtn_wr_addr),
    .rtn_wr_data   (rtn_wr_data),
    .lkp_rd_valid  (lkp_rd_valid),
    .lkp_rd_word   (lkp_rd_word),
    .pref_rd_grant (pref_rd_grant),
    .pref_rd_dvalid(pref_rd_dvalid),
    .pref_rd_data  (pref_rd_data)
  );

endmodule

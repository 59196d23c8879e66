module rsy_cand_axi (
  clk,
  rst_n,
  burst_valid,
  burst_data,
  burst_pop,
  beat_valid,
  beat_data,
  beat_pop,
  sched_disp_valid,
  sched_disp_slot,
  sched_slot_queue,
  sched_slot_tag,
  sched_slot_desc_addr,
  sched_slot_invalid,
  sched_slot_abort,
  sched_slot_fail,
  filt_job_records,
  filt_job_drop_spectrum,
  filt_job_drop_interval,
  filt_job_bins,
  pack_job_first,
  lkp_charge_valid,
  lkp_charge_slot,
  lkp_charge_cycles,
  axi_awvalid,
  axi_awready,
  axi_awid,
  axi_awaddr,
  axi_awlen,
  axi_awsize,
  axi_awburst,
  axi_wvalid,
  axi_wready,
  axi_wdata,
  axi_wstrb,
  axi_wlast,
  axi_bvalid,
  axi_bready,
  axi_bid,
  axi_bresp,
  cand_job_done,
  cmpl_valid,
  cmpl_slot,
  cmpl_queue,
  cmpl_select,
  cmpl_records,
  cmpl_read_error,
  cmpl_halt,
  wr_error_valid,
  wr_error_queue
);
  `include "rsy_params.vh"

  localparam QN = RSY_QUEUES;
  localparam JS = RSY_JOB_SLOTS;
  localparam BEAT_W = RSY_AXI_DW + RSY_AXI_SW;
  localparam BURST_W = RSY_AXI_AW + 4 + RSY_QW + 1 + 1 + 1;
  localparam TAG_W = 2;
  localparam ORDER_W = 1 + 1 + 4;
  localparam OUT_W = 5;
  localparam [OUT_W-1:0] OUT_MAX = RSY_WR_OUTSTANDING;
  localparam [3:0] CMPL_LEN = RSY_DESC_BEATS - 1;
  localparam CMPL_W = 8 * RSY_DESC_BYTES;

  input wire clk;
  input wire rst_n;
  input wire burst_valid;
  input wire [BURST_W-1:0] burst_data;
  output wire burst_pop;
  input wire beat_valid;
  input wire [BEAT_W-1:0] beat_data;
  output wire beat_pop;
  input wire sched_disp_valid;
  input wire sched_disp_slot;
  input wire [JS*RSY_QW-1:0] sched_slot_queue;
  input wire [JS*RSY_JTAG_W-1:0] sched_slot_tag;
  input wire [JS*RSY_AXI_AW-1:0] sched_slot_desc_addr;
  input wire [JS-1:0] sched_slot_invalid;
  input wire [JS-1:0] sched_slot_abort;
  input wire [JS-1:0] sched_slot_fail;
  input wire [JS*32-1:0] filt_job_records;
  input wire [JS*32-1:0] filt_job_drop_spectrum;
  input wire [JS*32-1:0] filt_job_drop_interval;
  input wire [JS*32-1:0] filt_job_bins;
  input wire [JS*RSY_CPTR_W-1:0] pack_job_first;
  input wire lkp_charge_valid;
  input wire lkp_charge_slot;
  input wire [RSY_CHARGE_W-1:0] lkp_charge_cycles;
  output wire axi_awvalid;
  input wire axi_awready;
  output wire [RSY_AXI_IDW-1:0] axi_awid;
  output wire [RSY_AXI_AW-1:0] axi_awaddr;
  output wire [7:0] axi_awlen;
  output wire [2:0] axi_awsize;
  output wire [1:0] axi_awburst;
  output wire axi_wvalid;
  input wire axi_wready;
  output wire [RSY_AXI_DW-1:0] axi_wdata;
  output wire [RSY_AXI_SW-1:0] axi_wstrb;
  output wire axi_wlast;
  input wire axi_bvalid;
  output wire axi_bready;
  // only queue numbers are issued as IDs, and SLVERR and DECERR share bit 1
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RSY_AXI_IDW-1:0] axi_bid;
  input wire [1:0] axi_bresp;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [JS-1:0] cand_job_done;
  output reg cmpl_valid;
  output reg cmpl_slot;
  output reg [RSY_QW-1:0] cmpl_queue;
  output reg [QN-1:0] cmpl_select;
  output reg [31:0] cmpl_records;
  output reg cmpl_read_error;
  output reg cmpl_halt;
  output reg wr_error_valid;
  output reg [RSY_QW-1:0] wr_error_queue;

  // burst request fields
  wire [RSY_AXI_AW-1:0] burst_addr;
  wire [3:0] burst_len;
  wire [RSY_QW-1:0] burst_queue;
  wire burst_slot;
  wire burst_job_end;
  wire burst_marker;

  assign burst_addr = burst_data[RSY_AXI_AW-1:0];
  assign burst_len = burst_data[RSY_AXI_AW+:4];
  assign burst_queue = burst_data[RSY_AXI_AW+4+:RSY_QW];
  assign burst_slot = burst_data[RSY_AXI_AW+4+RSY_QW];
  assign burst_job_end = burst_data[RSY_AXI_AW+4+RSY_QW+1];
  assign burst_marker = burst_data[RSY_AXI_AW+4+RSY_QW+2];

  // job tracking
  reg [JS-1:0] job_open_q;
  reg [JS-1:0] job_drained_q;
  reg [JS-1:0] job_write_error_q;
  reg [JS-1:0] cmpl_issued_q;
  reg [OUT_W-1:0] job_outstanding_q[0:JS-1];
  reg [2:0] cmpl_status_q[0:JS-1];
  reg [RSY_CHARGE_W-1:0] charge_q[0:JS-1];
  reg cmpl_ptr_q;
  reg [OUT_W-1:0] outstanding_q;

  wire cmpl_request;
  wire [2:0] status_now;
  wire [RSY_QW-1:0] cmpl_ptr_queue;

  assign cmpl_ptr_queue = sched_slot_queue[cmpl_ptr_q*RSY_QW+:RSY_QW];
  assign cmpl_request = job_open_q[cmpl_ptr_q] && job_drained_q[cmpl_ptr_q]
                     && (job_outstanding_q[cmpl_ptr_q] == {OUT_W{1'b0}})
                     && !cmpl_issued_q[cmpl_ptr_q];
  assign status_now = sched_slot_invalid[cmpl_ptr_q] ? RSY_ST_INVALID
                    : sched_slot_abort[cmpl_ptr_q] ? RSY_ST_ABORTED
                    : sched_slot_fail[cmpl_ptr_q] ? RSY_ST_READ_ERROR
                    : job_write_error_q[cmpl_ptr_q] ? RSY_ST_WRITE_ERROR
                    : RSY_ST_OK;

  // address channel
  reg aw_valid_q;
  reg [RSY_AXI_AW-1:0] aw_addr_q;
  reg [3:0] aw_len_q;
  reg [RSY_QW-1:0] aw_queue_q;
  reg aw_slot_q;
  reg aw_cmpl_q;

  wire aw_free;
  wire aw_room;
  wire load_cmpl;
  wire load_burst;
  wire aw_load;
  wire aw_fire;
  wire b_fire;

  assign aw_free = !aw_valid_q || axi_awready;
  assign aw_room = aw_free && (outstanding_q < OUT_MAX);
  assign load_cmpl = aw_room && cmpl_request;
  assign load_burst = aw_room && !cmpl_request && burst_valid && !burst_marker;
  assign aw_load = load_cmpl || load_burst;
  assign aw_fire = aw_valid_q && axi_awready;
  assign burst_pop = load_burst || (burst_valid && burst_marker);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= {RSY_AXI_AW{1'b0}};
      aw_len_q   <= 4'd0;
      aw_queue_q <= {RSY_QW{1'b0}};
      aw_slot_q  <= 1'b0;
      aw_cmpl_q  <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
      aw_addr_q <= load_cmpl ? sched_slot_desc_addr[cmpl_ptr_q*RSY_AXI_AW+:RSY_AXI_AW] : burst_addr;
      aw_len_q <= load_cmpl ? CMPL_LEN : burst_len;
      aw_queue_q <= load_cmpl ? cmpl_ptr_queue : burst_queue;
      aw_slot_q <= load_cmpl ? cmpl_ptr_q : burst_slot;
      aw_cmpl_q <= load_cmpl;
    end else if (aw_fire) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign axi_awvalid = aw_valid_q;
  assign axi_awid = {{(RSY_AXI_IDW - RSY_QW) {1'b0}}, aw_queue_q};
  assign axi_awaddr = aw_addr_q;
  assign axi_awlen = {4'd0, aw_len_q};
  assign axi_awsize = RSY_AXI_SIZE;
  assign axi_awburst = RSY_BURST_INCR;

  // per-queue response order
  // fifo status outputs below are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QN-1:0] tag_valid;
  wire [QN*TAG_W-1:0] tag_data;
  wire [RSY_QW-1:0] b_queue;
  /* verilator lint_on UNUSEDSIGNAL */
  wire b_cmpl;
  wire b_slot;
  wire b_error;

  assign b_fire  = axi_bvalid && axi_bready;
  assign b_queue = axi_bid[RSY_QW-1:0];
  assign b_cmpl  = tag_data[b_queue*TAG_W+1];
  assign b_slot  = tag_data[b_queue*TAG_W];
  assign b_error = axi_bresp[1];

  genvar queue;
  generate
    for (queue = 0; queue < QN; queue = queue + 1) begin : g_tags
      /* verilator lint_off UNUSEDSIGNAL */
      wire tag_in_ready;
      wire [4:0] tag_count;
      /* verilator lint_on UNUSEDSIGNAL */

      rsy_fifo #(
        .WIDTH(TAG_W),
        .DEPTH(RSY_WR_OUTSTANDING),
        .AW   (4)
      ) u_tags (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (aw_load && ((load_cmpl ? cmpl_ptr_queue : burst_queue) == queue)),
        .in_ready (tag_in_ready),
        .in_data  ({load_cmpl, load_cmpl ? cmpl_ptr_q : burst_slot}),
        .out_valid(tag_valid[queue]),
        .out_ready(b_fire && (b_queue == queue)),
        .out_data (tag_data[queue*TAG_W+:TAG_W]),
        .count    (tag_count)
      );
    end
  endgenerate

  // job state
  integer slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q <= {JS{1'b0}};
      job_drained_q <= {JS{1'b0}};
      job_write_error_q <= {JS{1'b0}};
      cmpl_issued_q <= {JS{1'b0}};
      cmpl_ptr_q <= 1'b0;
      outstanding_q <= {OUT_W{1'b0}};
      for (slot = 0; slot < JS; slot = slot + 1) begin
        job_outstanding_q[slot] <= {OUT_W{1'b0}};
        cmpl_status_q[slot] <= RSY_ST_OK;
        charge_q[slot] <= {RSY_CHARGE_W{1'b0}};
      end
    end else begin
      outstanding_q <= outstanding_q + {{(OUT_W - 1) {1'b0}}, aw_load} - {{(OUT_W - 1) {1'b0}}, b_fire};

      for (slot = 0; slot < JS; slot = slot + 1) begin
        if (sched_disp_valid && (sched_disp_slot == slot[0])) begin
          job_open_q[slot] <= 1'b1;
          job_drained_q[slot] <= 1'b0;
          job_write_error_q[slot] <= 1'b0;
          cmpl_issued_q[slot] <= 1'b0;
          charge_q[slot] <= {RSY_CHARGE_W{1'b0}};
        end else begin
          if (burst_pop && burst_job_end && (burst_slot == slot[0])) begin
            job_drained_q[slot] <= 1'b1;
          end
          if (b_fire && !b_cmpl && b_error && (b_slot == slot[0])) begin
            job_write_error_q[slot] <= 1'b1;
          end
          if (load_cmpl && (cmpl_ptr_q == slot[0])) begin
            cmpl_issued_q[slot] <= 1'b1;
            cmpl_status_q[slot] <= status_now;
          end
          if (b_fire && b_cmpl && (b_slot == slot[0])) begin
            job_open_q[slot] <= 1'b0;
          end
          if (lkp_charge_valid && (lkp_charge_slot == slot[0])) begin
            charge_q[slot] <= lkp_charge_cycles;
          end
        end

        job_outstanding_q[slot] <= job_outstanding_q[slot]
          + {{(OUT_W - 1) {1'b0}}, load_burst && (burst_slot == slot[0])}
          - {{(OUT_W - 1) {1'b0}}, b_fire && !b_cmpl && (b_slot == slot[0])};
      end

      if (load_cmpl) begin
        cmpl_ptr_q <= !cmpl_ptr_q;
      end
    end
  end

  // response events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_job_done <= {JS{1'b0}};
      cmpl_valid <= 1'b0;
      cmpl_slot <= 1'b0;
      cmpl_queue <= {RSY_QW{1'b0}};
      cmpl_select <= {QN{1'b0}};
      cmpl_records <= 32'd0;
      cmpl_read_error <= 1'b0;
      cmpl_halt <= 1'b0;
      wr_error_valid <= 1'b0;
      wr_error_queue <= {RSY_QW{1'b0}};
    end else begin
      cand_job_done <= {JS{1'b0}};
      if (b_fire && b_cmpl) begin
        cand_job_done[b_slot] <= 1'b1;
      end
      cmpl_valid <= b_fire && b_cmpl;
      cmpl_slot <= b_slot;
      cmpl_queue <= b_queue;
      // a one-hot copy of the completion queue, for the tail adders alone
      cmpl_select <= (b_fire && b_cmpl) ? ({{(QN - 1) {1'b0}}, 1'b1} << b_queue) : {QN{1'b0}};
      cmpl_records <= filt_job_records[b_slot*32+:32];
      cmpl_read_error <= (cmpl_status_q[b_slot] == RSY_ST_READ_ERROR);
      cmpl_halt <= b_error;
      wr_error_valid <= b_fire && b_error;
      wr_error_queue <= b_queue;
    end
  end

  reg b_ready_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_ready_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
    end
  end
  assign axi_bready = b_ready_q;

  // write data order
  wire order_valid;
  wire [ORDER_W-1:0] order_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire order_in_ready;
  wire [4:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire order_pop;
  wire order_cmpl;
  wire order_slot;
  wire [3:0] order_len;

  rsy_fifo #(
    .WIDTH(ORDER_W),
    .DEPTH(RSY_WR_OUTSTANDING),
    .AW   (4)
  ) u_order (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (aw_fire),
    .in_ready (order_in_ready),
    .in_data  ({aw_cmpl_q, aw_slot_q, aw_len_q}),
    .out_valid(order_valid),
    .out_ready(order_pop),
    .out_data (order_data),
    .count    (order_count)
  );

  assign order_cmpl = order_data[5];
  assign order_slot = order_data[4];
  assign order_len  = order_data[3:0];

  // completion record words
  wire [CMPL_W-1:0] cmpl_record;
  wire [RSY_AXI_DW-1:0] cmpl_beat;
  reg [3:0] w_beat_q;

  assign cmpl_record = {
    256'd0,
    {(32 - RSY_CHARGE_W) {1'b0}},
    charge_q[order_slot],
    filt_job_bins[order_slot*32+:32],
    filt_job_drop_interval[order_slot*32+:32],
    filt_job_drop_spectrum[order_slot*32+:32],
    filt_job_records[order_slot*32+:32],
    pack_job_first[order_slot*RSY_CPTR_W+:RSY_CPTR_W],
    sched_slot_tag[order_slot*RSY_JTAG_W+:RSY_JTAG_W],
    1'b1,
    28'd0,
    cmpl_status_q[order_slot]
  };

  generate
    if (RSY_DESC_BEATS == 1) begin : g_cmpl_one
      assign cmpl_beat = cmpl_record;
    end else begin : g_cmpl_two
      assign cmpl_beat = w_beat_q[0] ? cmpl_record[CMPL_W-1:RSY_AXI_DW] : cmpl_record[RSY_AXI_DW-1:0];
    end
  endgenerate

  // write data channel
  reg w_valid_q;
  reg [RSY_AXI_DW-1:0] w_data_q;
  reg [RSY_AXI_SW-1:0] w_strb_q;
  reg w_last_q;

  wire w_free;
  wire w_source_valid;
  wire w_load;
  wire w_end;

  assign w_free = !w_valid_q || axi_wready;
  assign w_source_valid = order_valid && (order_cmpl || beat_valid);
  assign w_load = w_free && w_source_valid;
  assign w_end = (w_beat_q == order_len);
  assign order_pop = w_load && w_end;
  assign beat_pop = w_load && !order_cmpl;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_strb_q  <= {RSY_AXI_SW{1'b0}};
      w_last_q  <= 1'b0;
      w_beat_q  <= 4'd0;
    end else begin
      if (w_load) begin
        w_valid_q <= 1'b1;
        w_strb_q  <= order_cmpl ? {RSY_AXI_SW{1'b1}} : beat_data[RSY_AXI_DW+:RSY_AXI_SW];
        w_last_q  <= w_end;
        w_beat_q  <= w_end ? 4'd0 : w_beat_q + 4'd1;
      end else if (axi_wready) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      w_data_q <= order_cmpl ? cmpl_beat : beat_data[RSY_AXI_DW-1:0];
    end
  end

  assign axi_wvalid = w_valid_q;
  assign axi_wdata  = w_data_q;
  assign axi_wstrb  = w_strb_q;
  assign axi_wlast  = w_last_q;

endmodule

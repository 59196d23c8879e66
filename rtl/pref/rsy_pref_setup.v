module rsy_pref_setup (
  clk,
  rst_n,
  sched_disp_valid,
  sched_disp_slot,
  sched_slot_nbins,
  setup_ready,
  setup_start,
  setup_valid,
  setup_slot,
  setup_lane,
  setup_last_burst,
  setup_last_len
);
  `include "rsy_params.vh"

  localparam SLOT_BINS_LOG2 = 7;
  localparam TL_W = RSY_NBINS_W + 2;
  localparam BI_W = RSY_NBINS_W - SLOT_BINS_LOG2;
  localparam JS = RSY_JOB_SLOTS;
  localparam NW = RSY_NBINS_W;
  localparam PW = RSY_NBINS_W + RSY_LOG2H;
  localparam LW = RSY_LANE_W;
  localparam BEAT_LOG2 = RSY_LOG2_BEAT_BINS;
  localparam [LW-1:0] LANE_LAST = RSY_H[LW-1:0] - 1'b1;
  localparam [LW-1:0] LANE_BEFORE_LAST = LANE_LAST - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire sched_disp_valid;
  input wire sched_disp_slot;
  input wire [JS*NW-1:0] sched_slot_nbins;
  output wire [JS-1:0] setup_ready;
  output wire [JS*TL_W-1:0] setup_start;
  output reg setup_valid;
  output reg setup_slot;
  output reg [LW-1:0] setup_lane;
  output reg [BI_W-1:0] setup_last_burst;
  output reg [7:0] setup_last_len;

  reg [TL_W-1:0] next_start_q;
  reg [TL_W-1:0] start_q[0:JS-1];
  reg [JS-1:0] pending_q;
  reg [JS-1:0] ready_q;
  reg order_q;
  reg busy_q;
  reg [NW-1:0] last_bin_q;
  reg [PW-1:0] product_q;
  reg [LW-1:0] lane_q;
  reg step_valid_q;

  wire [NW-1:0] disp_nbins;
  wire [NW-1:0] order_nbins;
  wire seq_begin;
  wire seq_zero;
  wire [NW-1:0] quotient;
  // the bins below a beat do not change the burst shape
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NW-1:0] last_bin;
  /* verilator lint_on UNUSEDSIGNAL */
  wire clamp;

  genvar slot;
  generate
    for (slot = 0; slot < JS; slot = slot + 1) begin : g_slot
      assign setup_start[slot*TL_W+:TL_W] = start_q[slot];
    end
  endgenerate

  assign setup_ready = ready_q;
  assign disp_nbins = sched_slot_nbins[sched_disp_slot*NW+:NW];
  assign order_nbins = sched_slot_nbins[order_q*NW+:NW];
  assign seq_begin = !busy_q && pending_q[order_q];
  assign seq_zero = (order_nbins == {NW{1'b0}});

  // output-bin timeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_start_q <= {TL_W{1'b0}};
      start_q[0]   <= {TL_W{1'b0}};
      start_q[1]   <= {TL_W{1'b0}};
    end else if (sched_disp_valid) begin
      start_q[sched_disp_slot] <= next_start_q;
      next_start_q <= next_start_q + {{(TL_W - NW) {1'b0}}, disp_nbins};
    end
  end

  // step the products (nbins-1)*h for h = 1..H, one lane per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {JS{1'b0}};
      ready_q <= {JS{1'b0}};
      order_q <= 1'b0;
      busy_q <= 1'b0;
      last_bin_q <= {NW{1'b0}};
      product_q <= {PW{1'b0}};
      lane_q <= {LW{1'b0}};
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= 1'b0;
      if (seq_begin) begin
        pending_q[order_q] <= 1'b0;
        if (seq_zero) begin
          ready_q[order_q] <= 1'b1;
          order_q <= !order_q;
        end else begin
          busy_q <= 1'b1;
          last_bin_q <= order_nbins - 1'b1;
          product_q <= {{RSY_LOG2H{1'b0}}, order_nbins - 1'b1};
          lane_q <= {LW{1'b0}};
          step_valid_q <= 1'b1;
        end
      end else if (busy_q) begin
        product_q <= product_q + {{RSY_LOG2H{1'b0}}, last_bin_q};
        lane_q <= lane_q + 1'b1;
        step_valid_q <= 1'b1;
        if (lane_q == LANE_BEFORE_LAST) begin
          busy_q <= 1'b0;
        end
      end
      if (setup_valid && (setup_lane == LANE_LAST)) begin
        ready_q[setup_slot] <= 1'b1;
        order_q <= !order_q;
      end
      if (sched_disp_valid) begin
        pending_q[sched_disp_slot] <= 1'b1;
        ready_q[sched_disp_slot]   <= 1'b0;
      end
    end
  end

  // last needed bin min(floor((nbins-1)*h/H)+1, nbins-1)
  assign quotient = product_q[PW-1:RSY_LOG2H];
  assign clamp = (quotient >= last_bin_q);
  assign last_bin = clamp ? last_bin_q : quotient + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_valid <= 1'b0;
      setup_slot <= 1'b0;
      setup_lane <= {LW{1'b0}};
      setup_last_burst <= {BI_W{1'b0}};
      setup_last_len <= 8'd0;
    end else begin
      setup_valid <= step_valid_q;
      setup_slot <= order_q;
      setup_lane <= lane_q;
      setup_last_burst <= last_bin[NW-1:SLOT_BINS_LOG2];
      setup_last_len <= {
        {(8 - SLOT_BINS_LOG2 + BEAT_LOG2) {1'b0}}, last_bin[SLOT_BINS_LOG2-1:BEAT_LOG2]
      };
    end
  end

endmodule

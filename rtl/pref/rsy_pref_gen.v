module rsy_pref_gen (
  clk,
  rst_n,
  sched_disp_valid,
  sched_disp_slot,
  sched_slot_valid,
  sched_slot_nbins,
  sched_slot_addr,
  sched_slot_kill,
  setup_ready,
  setup_start,
  setup_valid,
  setup_slot,
  setup_lane,
  setup_last_burst,
  setup_last_len,
  gen_grant,
  land_valid,
  land_slot,
  lkp_ring_release,
  gen_req,
  gen_horizon,
  gen_addr,
  gen_len,
  gen_job,
  gen_wrptr,
  gen_done,
  ring_alloc,
  ring_landed,
  ring_first,
  ring_rdptr
);
  `include "rsy_params.vh"

  parameter LANE = 0;

  localparam SLOT_BINS_LOG2 = 7;
  localparam TL_W = RSY_NBINS_W + 2;
  localparam HZ_FRAC = 16;
  localparam HZ_W = TL_W + HZ_FRAC;
  localparam BI_W = RSY_NBINS_W - SLOT_BINS_LOG2;

  // horizon step per burst is 128*H/h output bins, kept with HZ_FRAC fraction bits
  localparam HARMONIC = LANE + 1;
  localparam [HZ_W-1:0] HZ_STEP = ((RSY_SLOT_BINS * RSY_H) << HZ_FRAC) / HARMONIC;

  localparam JS = RSY_JOB_SLOTS;
  localparam AW = RSY_AXI_AW;
  localparam SW = RSY_SLOT_W;
  localparam SLOTS = RSY_RING_SLOTS;
  localparam [AW-1:0] STRIDE = RSY_SLOT_BYTES;

  input wire clk;
  input wire rst_n;
  input wire sched_disp_valid;
  input wire sched_disp_slot;
  input wire [JS-1:0] sched_slot_valid;
  input wire [JS*RSY_NBINS_W-1:0] sched_slot_nbins;
  input wire [JS*AW-1:0] sched_slot_addr;
  input wire [JS-1:0] sched_slot_kill;
  input wire [JS-1:0] setup_ready;
  input wire [JS*TL_W-1:0] setup_start;
  input wire setup_valid;
  input wire setup_slot;
  input wire [RSY_LANE_W-1:0] setup_lane;
  input wire [BI_W-1:0] setup_last_burst;
  input wire [7:0] setup_last_len;
  input wire gen_grant;
  input wire land_valid;
  input wire [SW-1:0] land_slot;
  input wire lkp_ring_release;
  output wire gen_req;
  output wire [TL_W-1:0] gen_horizon;
  output wire [AW-1:0] gen_addr;
  output wire [7:0] gen_len;
  output wire gen_job;
  output wire [SW-1:0] gen_wrptr;
  output wire [JS-1:0] gen_done;
  output wire [SLOTS-1:0] ring_alloc;
  output wire [SLOTS-1:0] ring_landed;
  output wire [SLOTS-1:0] ring_first;
  output wire [SW-1:0] ring_rdptr;

  reg job_q;
  reg active_q;
  reg started_q;
  reg [JS-1:0] done_q;
  reg [BI_W-1:0] burst_q;
  reg [AW-1:0] addr_q;
  reg [HZ_W-1:0] horizon_q;
  reg [BI_W-1:0] last_burst_q[0:JS-1];
  reg [7:0] last_len_q[0:JS-1];

  wire ring_free;
  wire job_present;
  wire job_zero;
  wire job_kill;
  wire job_start;
  wire job_skip;
  wire no_read;
  wire job_quit;
  wire burst_last;
  wire job_finish;
  wire alloc_valid;

  // current job
  assign job_present = sched_slot_valid[job_q] && !done_q[job_q];
  assign job_zero = (sched_slot_nbins[job_q*RSY_NBINS_W+:RSY_NBINS_W] == {RSY_NBINS_W{1'b0}});
  assign job_kill = sched_slot_kill[job_q];
  assign job_start = !active_q && job_present && !job_zero && setup_ready[job_q];
  assign job_skip = !active_q && job_present && job_zero;

  // a killed job that never allocated still gets one landed slot, so the lane sees its start
  assign no_read = active_q && job_kill && !started_q && ring_free;
  assign job_quit = active_q && job_kill && started_q;
  assign burst_last = (burst_q == last_burst_q[job_q]);
  assign job_finish = job_skip || no_read || job_quit || (gen_grant && burst_last);

  assign gen_req = active_q && !job_kill && ring_free;
  assign gen_horizon = horizon_q[HZ_W-1:HZ_FRAC];
  assign gen_addr = addr_q;
  assign gen_len = burst_last ? last_len_q[job_q] : RSY_BURST_BEATS[7:0] - 8'd1;
  assign gen_job = job_q;
  assign gen_done = done_q;

  // burst limits from the setup broadcast
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_burst_q[0] <= {BI_W{1'b0}};
      last_burst_q[1] <= {BI_W{1'b0}};
      last_len_q[0]   <= 8'd0;
      last_len_q[1]   <= 8'd0;
    end else if (setup_valid && (setup_lane == LANE[RSY_LANE_W-1:0])) begin
      last_burst_q[setup_slot] <= setup_last_burst;
      last_len_q[setup_slot]   <= setup_last_len;
    end
  end

  // job walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= 1'b0;
      active_q <= 1'b0;
      started_q <= 1'b0;
      done_q <= {JS{1'b0}};
    end else begin
      if (job_start) begin
        active_q  <= 1'b1;
        started_q <= 1'b0;
      end else if (job_finish) begin
        active_q <= 1'b0;
      end
      if (gen_grant) begin
        started_q <= 1'b1;
      end
      if (job_finish) begin
        job_q <= !job_q;
      end
      if (sched_disp_valid) begin
        done_q[sched_disp_slot] <= 1'b0;
      end
      if (job_finish) begin
        done_q[job_q] <= 1'b1;
      end
    end
  end

  // burst position and horizon
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_q <= {BI_W{1'b0}};
      addr_q <= {AW{1'b0}};
      horizon_q <= {HZ_W{1'b0}};
    end else if (job_start) begin
      burst_q <= {BI_W{1'b0}};
      addr_q <= sched_slot_addr[job_q*AW+:AW];
      horizon_q <= {setup_start[job_q*TL_W+:TL_W], {HZ_FRAC{1'b0}}};
    end else if (gen_grant) begin
      burst_q <= burst_q + 1'b1;
      addr_q <= addr_q + STRIDE;
      horizon_q <= horizon_q + HZ_STEP;
    end
  end

  assign alloc_valid = gen_grant || no_read;

  rsy_pref_ring u_ring (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_valid  (alloc_valid),
    .alloc_first  (!started_q),
    .alloc_landed (no_read),
    .land_valid   (land_valid),
    .land_slot    (land_slot),
    .release_valid(lkp_ring_release),
    .ring_free    (ring_free),
    .ring_wrptr   (gen_wrptr),
    .ring_alloc   (ring_alloc),
    .ring_landed  (ring_landed),
    .ring_first   (ring_first),
    .ring_rdptr   (ring_rdptr)
  );

endmodule

module rsy_tb;
  import rsy_tb_pkg::*;
  import rsy_ref_pkg::*;
  import rsy_upstream_pkg::*;
  import rsy_host_pkg::*;

  localparam int unsigned CLOCK_HALF = 1111;

  logic clk = 0;
  logic rst_n;

  always #(CLOCK_HALF) clk = ~clk;

  logic axi_arvalid;
  logic axi_arready;
  logic [RSY_AXI_IDW-1:0] axi_arid;
  logic [RSY_AXI_AW-1:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_rvalid;
  logic axi_rready;
  logic [RSY_AXI_IDW-1:0] axi_rid;
  logic [RSY_AXI_DW-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_awvalid;
  logic axi_awready;
  logic [RSY_AXI_IDW-1:0] axi_awid;
  logic [RSY_AXI_AW-1:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_wvalid;
  logic axi_wready;
  logic [RSY_AXI_DW-1:0] axi_wdata;
  logic [RSY_AXI_SW-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bvalid;
  logic axi_bready;
  logic [RSY_AXI_IDW-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic [RSY_QUEUES-1:0] irq;

  rsy_host_if host_if (.clk(clk));

  rsy_top u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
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
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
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
      .axi_bresp  (axi_bresp),
      .apb_psel   (host_if.psel),
      .apb_penable(host_if.penable),
      .apb_pwrite (host_if.pwrite),
      .apb_paddr  (host_if.paddr),
      .apb_pwdata (host_if.pwdata),
      .apb_pstrb  (host_if.pstrb),
      .apb_pprot  (host_if.pprot),
      .apb_prdata (host_if.prdata),
      .apb_pready (host_if.pready),
      .apb_pslverr(host_if.pslverr),
      .irq        (irq)
  );

  rsy_hbm u_hbm (
      .clk        (clk),
      .rst_n      (rst_n),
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
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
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
      .axi_bresp  (axi_bresp)
  );

  assign host_if.irq = 8'(irq);

  // reset window as the block sees it, two edges after rst_n rises
  logic [2:0] reset_sync;
  wire in_reset = !reset_sync[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_sync <= 3'b000;
    else reset_sync <= {reset_sync[1:0], 1'b1};
  end

  // nothing is offered or accepted in reset. RREADY may rise one cycle after the release, so a
  // registered ready is not flagged. The first clock edge is exempt, because a register that
  // starts at 0 never sees a falling reset and is cleared only by that edge.
  logic first_edge_done = 0;

  always @(posedge clk) first_edge_done <= 1;

  wire reset_checked = first_edge_done && in_reset;
  wire axi_handshake = axi_arvalid || axi_awvalid || axi_wvalid || axi_rready || axi_bready;

  a_quiet_axi :
  assert property (@(posedge clk) reset_checked |-> !axi_handshake)
  else fail("axi handshake signal high in reset");

  a_quiet_apb :
  assert property (@(posedge clk) reset_checked |-> !host_if.pready)
  else fail("apb_pready high in reset");

  a_rready :
  assert property (@(posedge clk) reset_sync[2] |-> axi_rready)
  else fail("axi_rready low outside reset");

  a_known :
  assert property (@(posedge clk) first_edge_done |-> !$isunknown(
      {axi_arvalid, axi_awvalid, axi_wvalid, axi_rready, axi_bready, host_if.pready, irq}
  ))
  else fail("unknown value on a control output");

  rsy_host host;
  rsy_spectrum_gen gen;
  int unsigned seed;
  string build_name;
  string out_dir;

  // cycle count and watchdog
  longint unsigned cycles = 0;
  longint unsigned watchdog_limit = 0;
  string test_name;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (watchdog_limit != 0 && cycles >= watchdog_limit) begin
      fail($sformatf("watchdog: %0s ran past %0d cycles", test_name, watchdog_limit));
      report_state();
      $finish;
    end
  end

  // a DONE interrupt follows every completion response, while DONE is enabled
  localparam int unsigned IRQ_LATENCY = 64;
  int unsigned completions_seen[RSY_QUEUES];
  int unsigned irq_wait[RSY_QUEUES];

  always @(posedge clk) begin
    for (int q = 0; q < RSY_QUEUES; q++) begin
      if (in_reset) begin
        completions_seen[q] = u_hbm.completion_responses[q];
        irq_wait[q] = 0;
      end else begin
        if (u_hbm.completion_responses[q] != completions_seen[q]) begin
          completions_seen[q] = u_hbm.completion_responses[q];
          if (irq_wait[q] == 0) irq_wait[q] = IRQ_LATENCY;
        end
        if (irq_wait[q] > 0) begin
          if (irq[q] === 1'b1) irq_wait[q] = 0;
          else if (--irq_wait[q] == 0)
            fail($sformatf("queue %0d: no interrupt %0d cycles after a completion", q, IRQ_LATENCY
                 ));
        end
      end
    end
  end

  // job timing taken from the dispatch and adder nets
  typedef struct {
    longint unsigned dispatch;
    longint unsigned last;
    longint unsigned bin_count;
  } job_timing_t;

  longint unsigned slot_dispatch[2];
  longint unsigned slot_bins[2];
  job_timing_t timings[$];

  // a netlist keeps none of these nets, so its runs time no jobs
`ifndef RSY_NETLIST
  always @(posedge clk) begin
    if (!in_reset) begin
      if (u_dut.sched_disp_valid === 1'b1) begin
        if (host.verbose > 0)
          $display(
              "[%0d] dispatch into slot %0d from queue %0d",
              cycles,
              u_dut.sched_disp_slot,
              u_dut.sched_disp_queue
          );
        slot_dispatch[u_dut.sched_disp_slot] = cycles;
        slot_bins[u_dut.sched_disp_slot] = 0;
      end
      if (u_dut.hsum_valid === 1'b1) begin
        if (!u_dut.hsum_nodata) slot_bins[u_dut.hsum_slot]++;
        if (u_dut.hsum_last) begin
          job_timing_t timing;
          timing.dispatch = slot_dispatch[u_dut.hsum_slot];
          timing.last = cycles;
          timing.bin_count = slot_bins[u_dut.hsum_slot];
          timings.push_back(timing);
        end
      end
    end
  end
`endif

  // state for a hang report
  function automatic void report_state();
    foreach (host.queues[q])
    if (host.queues[q].configured)
      $display(
          "queue %0d: %0d jobs posted and not completed, %0d completed, tail %0d",
          q,
          host.queues[q].pending.size(),
          host.queues[q].jobs,
          host.queues[q].desc_tail
      );
    $display("memory: %0d reads and %0d write bursts outstanding, %0d R beats, %0d W beats",
             u_hbm.reads.size(), u_hbm.write_outstanding, u_hbm.r_beats, u_hbm.w_beats);
    $display("adder: %0d jobs ended, slot bins %0d %0d", timings.size(), slot_bins[0],
             slot_bins[1]);
  endfunction

  `include "rsy_tests.svh"
`ifndef RSY_NETLIST
  `include "rsy_queue_tests.svh"
  `include "rsy_mutant_tests.svh"
  `include "rsy_random_tests.svh"
`endif

  initial begin
    rst_n = 1;
    seed  = plusarg_int("SEED", 1);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (!$value$plusargs("OUTDIR=%s", out_dir)) out_dir = "build/tb/out";
    build_name = (RSY_H == 32) ? "large" : "small";
    watchdog_limit = plusarg_int("CYCLES", 200000);
    host = new(host_if, seed);
    host.verbose = plusarg_int("VERBOSE", 0);
    gen = new(seed);
`ifndef RSY_NETLIST
    if (test_name == "random_init") check_random_start();
`endif

    // a falling edge well before the first clock edge, so registers with an asynchronous reset
    // are cleared even when the simulator starts rst_n at 0
    #(CLOCK_HALF / 4);
    rst_n = 0;

    reset_block(10);
    $display("test %0s, %0s build, seed %0d", test_name, build_name, seed);
    case (test_name)
      "all_sums": test_all_sums();
      "random_spectra": test_random_spectra();
      "end_clamp": test_end_clamp();
      "low_bins": test_low_bins();
      "plateau_edges": test_plateau_edges();
      "smallest": test_smallest();
`ifndef RSY_NETLIST
      "back_to_back_w": test_back_to_back_w();
      "random_init": test_random_init();
`endif
      "all_levels": test_all_levels();
      "quota_then_ordinary": test_quota_then_ordinary();
      "reset_mid_traffic": test_reset_mid_traffic();
      "throughput": test_throughput(1);
      "throughput_b2b": test_throughput(2);
      "registers": test_registers();
      default: begin
        bit found;
`ifndef RSY_NETLIST
        run_queue_test(test_name, found);
        if (!found) run_mutant_test(test_name, found);
        if (!found) run_random_test(test_name, found);
`endif
        if (!found) fail($sformatf("unknown test '%0s'", test_name));
      end
    endcase
    finish_test();
  end

endmodule

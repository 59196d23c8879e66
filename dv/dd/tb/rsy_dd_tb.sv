module rsy_dd_tb;
  import rsy_tb_pkg::*;
  import rsy_dd_ref_pkg::*;
  import rsy_dd_tb_pkg::*;

  localparam int unsigned CLOCK_HALF = 1111;

  logic clk = 0;
  logic rst_n;

  always #(CLOCK_HALF) clk = ~clk;

  logic axi_arvalid;
  logic axi_arready;
  logic [RSY_DD_AXI_IDW-1:0] axi_arid;
  logic [RSY_DD_AXI_AW-1:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_rvalid;
  logic axi_rready;
  logic [RSY_DD_AXI_IDW-1:0] axi_rid;
  logic [RSY_DD_AXI_DW-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_awvalid;
  logic axi_awready;
  logic [RSY_DD_AXI_IDW-1:0] axi_awid;
  logic [RSY_DD_AXI_AW-1:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_wvalid;
  logic axi_wready;
  logic [RSY_DD_AXI_DW-1:0] axi_wdata;
  logic [RSY_DD_AXI_SW-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bvalid;
  logic axi_bready;
  logic [RSY_DD_AXI_IDW-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic irq;

  rsy_dd_host_if host_if (.clk(clk));

  rsy_dd_top u_dut (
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

  rsy_hbm #(
      .DATA_W      (RSY_DD_AXI_DW),
      .DEDISPERSION(1),
      .ROW_TAGS    (RSY_DD_RD_TAGS),
      .WRITE_LIMIT (RSY_DD_WR_OUTSTANDING)
  ) u_hbm (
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

  assign host_if.irq = irq;

  // reset window as the block sees it, two edges after rst_n rises
  logic [2:0] reset_sync;
  wire in_reset = !reset_sync[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_sync <= 3'b000;
    else reset_sync <= {reset_sync[1:0], 1'b1};
  end

  // the first clock edge is exempt, because a register that starts at 0 never sees a falling
  // reset and is cleared only by that edge
  logic first_edge_done = 0;

  always @(posedge clk) first_edge_done <= 1;

  wire reset_checked = first_edge_done && in_reset;
  wire axi_handshake = axi_arvalid || axi_awvalid || axi_wvalid || axi_rready || axi_bready;

  a_quiet_axi :
  assert property (@(posedge clk) reset_checked |-> !axi_handshake)
  else fail("axi handshake signal high in reset");

  a_quiet_apb :
  assert property (@(posedge clk) reset_checked |-> !host_if.pready && !irq)
  else fail("apb_pready or irq high in reset");

  a_rready :
  assert property (@(posedge clk) reset_sync[2] |-> axi_rready)
  else fail("axi_rready low outside reset");

  a_known :
  assert property (@(posedge clk) first_edge_done |-> !$isunknown(
      {axi_arvalid, axi_awvalid, axi_wvalid, axi_rready, axi_bready, host_if.pready, irq}
  ))
  else fail("unknown value on a control output");

  rsy_dd_monitor monitor;
  rsy_dd_host host;
  rsy_rand rnd;
  int unsigned seed;
  string build_name;
  string out_dir;
  string test_name;

  // cycle count and watchdog
  longint unsigned cycles = 0;
  longint unsigned watchdog_limit = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (watchdog_limit != 0 && cycles >= watchdog_limit) begin
      fail($sformatf("watchdog: %0s ran past %0d cycles", test_name, watchdog_limit));
      report_state();
      $finish;
    end
  end

  // port monitor
  bit ar_waiting = 0;
  bit aw_waiting = 0;

  always @(posedge clk) begin
    if (in_reset || monitor == null) begin
      ar_waiting = 0;
      aw_waiting = 0;
      if (monitor != null) monitor.forget();
    end else begin
      if (axi_arvalid === 1'b1 && !ar_waiting) monitor.on_ar_offer(cycles, axi_arid);
      if (axi_arvalid === 1'b1 && axi_arready === 1'b1)
        monitor.on_ar(cycles, axi_arid, axi_araddr, axi_arlen + 1);
      ar_waiting = axi_arvalid === 1'b1 && axi_arready !== 1'b1;

      if (axi_awvalid === 1'b1 && !aw_waiting) monitor.on_aw_offer(cycles, axi_awaddr);
      if (axi_awvalid === 1'b1 && axi_awready === 1'b1)
        monitor.on_aw(cycles, axi_awaddr, axi_awlen + 1);
      aw_waiting = axi_awvalid === 1'b1 && axi_awready !== 1'b1;

      if (axi_rvalid === 1'b1 && axi_rready === 1'b1) monitor.on_r(cycles, axi_rid, axi_rlast);

      if (axi_wvalid === 1'b1) monitor.on_w_valid();
      if (axi_wvalid === 1'b1 && axi_wready === 1'b1)
        monitor.on_w(cycles, axi_wdata, axi_wstrb, axi_wlast);
      if (axi_bvalid === 1'b1 && axi_bready === 1'b1) monitor.on_b(cycles, axi_bresp);
    end
  end

  // a DONE interrupt follows every completion record while DONE is enabled
  localparam int unsigned IRQ_LATENCY = 64;
  longint unsigned completions_seen = 0;
  int unsigned irq_wait = 0;

  always @(posedge clk) begin
    if (in_reset || monitor == null || host == null) begin
      irq_wait = 0;
      if (monitor != null) completions_seen = monitor.completions;
    end else begin
      if (monitor.completions != completions_seen) begin
        completions_seen = monitor.completions;
        if (host.use_irq && irq_wait == 0) irq_wait = IRQ_LATENCY;
      end
      if (irq_wait > 0) begin
        if (irq === 1'b1) irq_wait = 0;
        else if (--irq_wait == 0)
          fail($sformatf("no interrupt %0d cycles after a completion record", IRQ_LATENCY));
      end
    end
  end

  // helpers shared by every test file

  task automatic require(bit condition, string message);
    if (!condition) fail($sformatf("%0s: %0s", test_name, message));
  endtask

  task automatic progress(string message);
    if (host.verbose > 0) $display("[%0d] %0s: %0s", cycles, test_name, message);
  endtask

  task automatic finish_test();
    if (error_count == 0) $display("TEST %0s PASS", test_name);
    else $error("TEST %0s FAIL with %0d errors", test_name, error_count);
    $finish;
  endtask

  task automatic reset_block(int unsigned cycles_low);
    rst_n = 0;
    repeat (cycles_low) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    repeat (3) @(posedge clk);
  endtask

  function automatic void report_state();
    $display("host: %0d jobs posted and not completed, %0d completed, tail %0d, head %0d",
             host.pending.size(), host.completed.size(), host.tail, host.head);
    if (host.pending.size() > 0)
      $display("oldest pending: %0s, %0d row bursts, %0d output bursts, record %0s",
               host.pending[0].describe(), host.pending[0].row_bursts,
               host.pending[0].out_bursts.size(),
               host.pending[0].record_done ? "done" : "not seen");
    $display("memory: %0d reads and %0d write bursts outstanding, %0d R beats, %0d W beats",
             u_hbm.reads.size(), u_hbm.write_outstanding, u_hbm.r_beats, u_hbm.w_beats);
  endfunction

  `include "rsy_dd_tests.svh"
`ifndef RSY_NETLIST
  // these read nets inside the block, which a netlist does not keep
  `include "rsy_dd_error_tests.svh"
  `include "rsy_dd_reg_tests.svh"
`endif
  `include "rsy_dd_timing_tests.svh"
  `include "rsy_dd_cover_tests.svh"

  initial begin
    bit handled;
    rst_n = 1;
    seed  = plusarg_int("SEED", 1);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (!$value$plusargs("OUTDIR=%s", out_dir)) out_dir = "build/dd/out";
    build_name = (RSY_DD_R == 16) ? "large" : "small";
    watchdog_limit = plusarg_int("CYCLES", 400000);
    rnd = new(seed, 11);
    monitor = new();
    host = new(host_if, monitor, seed);
    host.verbose = plusarg_int("VERBOSE", 0);
    monitor.verbose = host.verbose;

    // a falling edge well before the first clock edge, so registers with an asynchronous reset
    // are cleared even when the simulator starts rst_n at 0
    #(CLOCK_HALF / 4);
    rst_n = 0;

    reset_block(10);
    $display("test %0s, %0s build, seed %0d", test_name, build_name, seed);
    handled = 0;
    run_tests(test_name, handled);
`ifndef RSY_NETLIST
    if (!handled) run_error_tests(test_name, handled);
    if (!handled) run_reg_tests(test_name, handled);
`endif
    if (!handled) run_timing_tests(test_name, handled);
    if (!handled) run_cover_tests(test_name, handled);
    if (!handled) fail($sformatf("unknown test '%0s'", test_name));
    finish_test();
  end

endmodule

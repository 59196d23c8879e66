module rsy_dd_reset_tb;
  `include "rsy_dd_params.vh"

  localparam int unsigned CLOCK_HALF = 1111;
  localparam int unsigned RESET_CYCLES = 6;
  localparam int unsigned IDLE_CYCLES = 400;

  // the block leaves reset on the second edge after the release
  localparam int unsigned SYNC_EDGES = 2;

  logic clk = 0;
  logic rst_n = 0;

  always #(CLOCK_HALF) clk = ~clk;

  wire axi_arvalid;
  wire [RSY_DD_AXI_IDW-1:0] axi_arid;
  wire [RSY_DD_AXI_AW-1:0] axi_araddr;
  wire [7:0] axi_arlen;
  wire [2:0] axi_arsize;
  wire [1:0] axi_arburst;
  wire axi_rready;
  wire axi_awvalid;
  wire [RSY_DD_AXI_IDW-1:0] axi_awid;
  wire [RSY_DD_AXI_AW-1:0] axi_awaddr;
  wire [7:0] axi_awlen;
  wire [2:0] axi_awsize;
  wire [1:0] axi_awburst;
  wire axi_wvalid;
  wire [RSY_DD_AXI_DW-1:0] axi_wdata;
  wire [RSY_DD_AXI_SW-1:0] axi_wstrb;
  wire axi_wlast;
  wire axi_bready;
  wire [RSY_DD_APB_DW-1:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;

  // idle bus: the memory is always ready and returns nothing, the host never selects the block
  rsy_dd_top u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .axi_arvalid(axi_arvalid),
      .axi_arready(1'b1),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_rvalid (1'b0),
      .axi_rready (axi_rready),
      .axi_rid    ({RSY_DD_AXI_IDW{1'b0}}),
      .axi_rdata  ({RSY_DD_AXI_DW{1'b0}}),
      .axi_rresp  (2'b00),
      .axi_rlast  (1'b0),
      .axi_awvalid(axi_awvalid),
      .axi_awready(1'b1),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_wvalid (axi_wvalid),
      .axi_wready (1'b1),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_bvalid (1'b0),
      .axi_bready (axi_bready),
      .axi_bid    ({RSY_DD_AXI_IDW{1'b0}}),
      .axi_bresp  (2'b00),
      .apb_psel   (1'b0),
      .apb_penable(1'b0),
      .apb_pwrite (1'b0),
      .apb_paddr  ({RSY_DD_APB_AW{1'b0}}),
      .apb_pwdata ({RSY_DD_APB_DW{1'b0}}),
      .apb_pstrb  (4'h0),
      .apb_pprot  (3'b000),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq        (irq)
  );

  wire [7:0] controls = {
    axi_arvalid, axi_awvalid, axi_wvalid, axi_rready, axi_bready, apb_pready, apb_pslverr, irq
  };
  wire [6:0] quiet = {axi_arvalid, axi_awvalid, axi_wvalid, axi_rready, axi_bready, apb_pready, irq};

  int unsigned errors = 0;
  int unsigned checked = 0;

  task automatic check(string phase, int unsigned cycle, bit in_reset);
    checked++;
    if ($isunknown(controls)) begin
      errors++;
      $error("%0s, cycle %0d: unknown control output (arvalid %b awvalid %b wvalid %b rready %b bready %b pready %b pslverr %b irq %b)",
             phase, cycle, axi_arvalid, axi_awvalid, axi_wvalid, axi_rready, axi_bready,
             apb_pready, apb_pslverr, irq);
    end else if (in_reset && quiet != 0) begin
      errors++;
      $error("%0s, cycle %0d: handshake or irq high in reset (%b)", phase, cycle, quiet);
    end else if (!in_reset && cycle > 0 && (axi_rready !== 1'b1 || axi_arvalid || axi_awvalid || axi_wvalid)) begin
      // ENABLE is never set, so no request may be offered
      errors++;
      $error("%0s, cycle %0d: rready %b, arvalid %b, awvalid %b, wvalid %b", phase, cycle,
             axi_rready, axi_arvalid, axi_awvalid, axi_wvalid);
    end
  endtask

  // outputs are sampled half a cycle after each rising edge
  initial begin
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check("rst_n low", cycle, 1);
    end
    rst_n = 1;

    for (int cycle = 0; cycle < SYNC_EDGES; cycle++) begin
      @(negedge clk);
      check("synchronized reset", cycle, 1);
    end

    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check("after reset", cycle, 0);
    end

    if (checked != RESET_CYCLES + SYNC_EDGES + IDLE_CYCLES)
      $error("%0d of %0d cycles checked", checked, RESET_CYCLES + SYNC_EDGES + IDLE_CYCLES);
    else if (errors == 0) $display("TEST reset_from_x PASS (%0d cycles checked)", checked);
    else $error("TEST reset_from_x FAIL with %0d errors", errors);
    $finish;
  end

endmodule

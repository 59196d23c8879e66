module rsy_dd_chk_selftest #(
  parameter int WR_LIMIT = 2
);
  localparam int R = 16;
  localparam int DW = 512;
  localparam int SW = 64;

  logic clk = 0;
  always #1111 clk = ~clk;

  int unsigned fault;
  initial if (!$value$plusargs("FAULT=%d", fault)) fault = 0;

  // ports
  logic rst_n;
  logic [1:0] sync_q;
  logic rst_sync_n;
  logic axi_arvalid, axi_arready;
  logic [6:0] axi_arid;
  logic [39:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_rvalid, axi_rready;
  logic [6:0] axi_rid;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_awvalid, axi_awready;
  logic [6:0] axi_awid;
  logic [39:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_wvalid, axi_wready;
  logic [DW-1:0] axi_wdata;
  logic [SW-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bvalid, axi_bready;
  logic [6:0] axi_bid;
  logic [1:0] axi_bresp;
  logic apb_psel, apb_penable, apb_pwrite, apb_pready, apb_pslverr;
  logic [15:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic irq;

  // internal interfaces
  logic regs_enable;
  logic job_start, job_active, job_invalid, job_stop, job_table, job_next_table;
  logic [39:0] job_desc_addr;
  logic job_narrow;
  logic [3:0] job_c;
  logic [39:0] job_in_base;
  logic [31:0] job_in_pitch;
  logic [24:0] job_len;
  logic [39:0] job_out_base;
  logic [31:0] job_out_pitch;
  logic [24:0] job_tout;
  logic [39:0] job_table_base;
  logic [39:0] job_next_table_base;
  logic [3:0] job_next_c;
  logic job_ev_abort_done;
  logic [2:0] job_status;
  logic job_abort_done;
  logic regs_abort;
  logic out_write_error;
  logic fetch_desc_ack;
  logic fetch_tag_valid;
  logic [5:0] fetch_tag_id;
  logic [3:0] fetch_tag_ring;
  logic [2:0] fetch_tag_slot;
  logic [2:0] fetch_tag_word;
  logic rows_idle_force_low;
  logic rtn_tag_free;
  logic [5:0] rtn_tag_free_id;
  logic rtn_fill_valid;
  logic [3:0] rtn_fill_ring;
  logic [2:0] rtn_fill_slot;
  logic rtn_desc_valid, rtn_table_valid;
  logic [R-1:0] tree_slot_free;
  logic out_record_offer, out_done;
  int rows_live;
  wire fetch_rows_idle = rows_live == 0 && !rows_idle_force_low;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_q <= 2'b00;
    else sync_q <= {sync_q[0], 1'b1};
  end

  assign rst_sync_n = (fault == 2) ? sync_q[0] : sync_q[1];

  always @(posedge clk) begin
    if (fetch_tag_valid) rows_live++;
    if (axi_rvalid && axi_rready && axi_rlast && axi_rid < 64) rows_live--;
  end

  rsy_dd_top_axi_chk #(
    .WR_OUTSTANDING(WR_LIMIT)
  ) u_axi_chk (
    .*
  );

  rsy_dd_top_flow_chk u_flow_chk (.*);

  // stimulus, changed on the falling edge
  task automatic step(int unsigned cycles = 1);
    repeat (cycles) begin
      @(negedge clk);
      clear();
    end
  endtask

  task automatic clear();
    fetch_desc_ack = 0;
    fetch_tag_valid = 0;
    rtn_tag_free = 0;
    rtn_fill_valid = 0;
    rtn_desc_valid = 0;
    rtn_table_valid = 0;
    tree_slot_free = '0;
    out_record_offer = 0;
    out_done = 0;
    job_start = 0;
    job_ev_abort_done = 0;
    regs_abort = 0;
    out_write_error = 0;
    axi_arvalid = 0;
    axi_arready = 0;
    axi_rvalid = 0;
    axi_rlast = 0;
    axi_awvalid = 0;
    axi_awready = 0;
    axi_wvalid = 0;
    axi_wready = 0;
    axi_wlast = 0;
    axi_bvalid = 0;
    apb_psel = 0;
    apb_penable = 0;
    apb_pready = 0;
  endtask

  task automatic apb_write(bit [15:0] address, bit [31:0] data);
    apb_psel = 1;
    apb_pwrite = 1;
    apb_paddr = address;
    apb_pwdata = data;
    step();
    apb_psel = 1;
    apb_penable = 1;
    apb_pready = (fault == 23);
    step();
    apb_psel = 1;
    apb_penable = 1;
    apb_pready = 1;
    step();
  endtask

  // offer an AR for waits cycles, then take it
  task automatic ar(bit [6:0] id, bit [39:0] address, bit [7:0] len, int waits, int ring = 0,
                    int slot = 0);
    for (int cycle = 0; cycle <= waits; cycle++) begin
      axi_arvalid = 1;
      axi_arid = id;
      axi_araddr = address;
      axi_arlen = len;
      axi_arsize = 3'd6;
      axi_arburst = (fault == 9 && id == 64) ? 2'b10 : 2'b01;
      if (fault == 6 && cycle == 1) axi_araddr = address + 64;
      if (fault == 25 && cycle == 0) axi_araddr = 'x;
      axi_arready = cycle == waits;
      if (cycle == waits && id < 64 && !(fault == 26 && id == 6)) begin
        fetch_tag_valid = 1;
        fetch_tag_id = id[5:0];
        fetch_tag_ring = 4'(ring);
        fetch_tag_slot = 3'(slot);
        fetch_tag_word = (fault == 27) ? 3'd7 : address[8:6];
      end
      if (cycle == waits && id == 64 && fault != 29) fetch_desc_ack = 1;
      step();
    end
  endtask

  task automatic r_beats(bit [6:0] id, int beats, int last_at = -1);
    for (int beat = 0; beat < beats; beat++) begin
      axi_rvalid = 1;
      axi_rid = id;
      axi_rresp = 2'b00;
      axi_rlast = (last_at >= 0) ? beat == last_at : beat == beats - 1;
      rtn_desc_valid = id == 64;
      rtn_table_valid = id == 65;
      step();
    end
  endtask

  task automatic aw(bit [39:0] address, bit [7:0] len, int waits, bit record = 0);
    for (int cycle = 0; cycle <= waits; cycle++) begin
      axi_awvalid = !(fault == 7 && cycle == 1);
      axi_awid = (fault == 13 && !record) ? 7'd1 : 7'd0;
      axi_awaddr = address;
      axi_awlen = len;
      axi_awsize = 3'd6;
      axi_awburst = 2'b01;
      if (fault == 52 && !record) axi_awaddr = 'x;
      axi_awready = cycle == waits;
      out_record_offer = record && cycle == 0;
      step();
    end
  endtask

  task automatic w_beats(int beats, int waits = 0);
    for (int beat = 0; beat < beats; beat++) begin
      for (int cycle = 0; cycle <= ((beat == 0) ? waits : 0); cycle++) begin
        axi_wvalid = 1;
        axi_wdata = {16{32'(beat)}};
        if (fault == 8 && cycle == 1) axi_wdata = '1;
        if (fault == 53) axi_wdata = 'x;
        axi_wstrb = '1;
        if (fault == 15 && beat == 1) axi_wstrb[3] = 0;
        axi_wlast = (fault == 17) ? beat == beats - 2 : beat == beats - 1;
        axi_wready = cycle == ((beat == 0) ? waits : 0);
        step();
      end
    end
  endtask

  task automatic b_response();
    axi_bvalid = 1;
    axi_bid = 0;
    axi_bresp = 2'b00;
    step();
  endtask

  task automatic baseline();
    // reset with every port quiet
    rst_n = 1;
    #300 rst_n = 0;
    step(3);
    if (fault == 1) axi_arvalid = 1;
    step();
    rst_n = 1;
    step(2);
    axi_rready = (fault != 3);
    axi_bready = (fault != 4);
    irq = (fault == 24) ? 1'bx : 1'b0;
    step(2);
    axi_rready = 1;
    axi_bready = 1;
    irq = 0;
    step(2);

    // enable, then a descriptor read
    if (fault == 5) ar(7'd64, 40'h1000, 8'd0, 0);
    apb_write(16'h0008, 32'h1);
    regs_enable = 1;
    step();
    if (fault != 5) ar(7'd64, 40'h1000, (fault == 12) ? 8'd1 : 8'd0, 1);
    if (fault == 19) ar(7'd64, 40'h1040, 8'd0, 0);
    step(3);
    r_beats(7'd64, 1);
    rtn_desc_valid = (fault == 34);
    step();

    // first job, a table read and two row bursts of ring 3
    if (fault == 43) ar(7'd0, 40'h10000, 8'd0, 0, 5, 0);
    job_start = 1;
    job_active = 1;
    job_table = (fault != 45);
    job_desc_addr = 40'h1000;
    step();
    if (fault == 44) job_stop = 1;
    ar(7'd65, (fault == 56) ? 40'h2200 : 40'h2000, 8'd7, 0);
    ar(7'd5, 40'h10080, (fault == 10) ? 8'd6 : 8'd5, 2, 3, 0);
    job_stop = 0;
    if (fault == 18) ar(7'd5, 40'h10200, 8'd7, 0, 3, 1);
    else if (fault == 11) ar(7'd66, 40'h10200, 8'd7, 0);
    else if (fault == 36) ar(7'd6, 40'h10200, 8'd7, 0, 3, 0);
    else if (fault == 38) ar(7'd6, 40'h10200, 8'd7, 0, 3, 2);
    else if (fault == 54) ar(7'd6, 40'hfe00, 8'd7, 0, 3, 1);
    else ar(7'd6, 40'h10200, 8'd7, 0, 3, 1);
    if (fault == 21) r_beats(7'd7, 1);
    if (fault == 32) rtn_tag_free = 1;
    rtn_tag_free_id = 5;
    if (fault == 33) begin
      rtn_fill_valid = 1;
      rtn_fill_ring = 3;
      rtn_fill_slot = 0;
    end
    r_beats(7'd65, 8);
    rtn_table_valid = (fault == 35);
    step();
    r_beats(7'd5, 6, (fault == 31) ? 4 : -1);
    rtn_tag_free = 1;
    rtn_tag_free_id = 5;
    step();
    if (fault != 37) begin
      rtn_fill_valid = 1;
      rtn_fill_ring = 3;
      rtn_fill_slot = 0;
    end
    step();
    tree_slot_free[3] = 1;
    step();
    if (fault == 37) ar(7'd7, 40'h10400, 8'd7, 0, 3, 0);
    r_beats(7'd6, 8);
    rtn_tag_free = 1;
    rtn_tag_free_id = 6;
    step();
    if (fault != 42) begin
      rtn_fill_valid = 1;
      rtn_fill_ring = 3;
      rtn_fill_slot = 1;
    end
    step();
    tree_slot_free[3] = 1;
    if (fault == 39) tree_slot_free[4] = 1;
    step();
    if (fault == 40) job_active = 0;
    step();
    job_active = 1;

    // two output bursts overlap, the second waits for W
    if (fault == 16) begin
      axi_wvalid = 1;
      axi_wstrb = '1;
      step();
    end
    aw(40'h30000, 8'd3, 1);
    if (fault == 14) aw(40'h301c0, 8'd3, 0);
    else if (fault == 55) aw(40'h30140, 8'd3, 0);
    else aw(40'h30100, 8'd3, 0);
    if (fault == 20) aw(40'h30200, 8'd0, 0);
    w_beats(4, 2);
    w_beats(4);
    if (fault == 41) job_start = 1;
    step();
    b_response();
    if (fault == 49) begin
      aw(40'h1000, 8'd0, 0, 1);
      w_beats(1);
      b_response();
      out_done = 1;
      job_active = 1;
      step();
      job_active = 0;
      step(4);
      return;
    end
    b_response();
    if (fault == 22) b_response();
    out_write_error = 1;
    job_status = (fault == 57) ? 3'd0 : 3'd4;
    step(2);

    // completion record
    if (fault == 48) rows_idle_force_low = 1;
    aw((fault == 47) ? 40'h1040 : 40'h1000, 8'd0, 1, 1);
    rows_idle_force_low = 0;
    w_beats(1);
    b_response();
    out_done = 1;
    step();
    job_active = 0;
    step(3);

    // second job, invalid
    job_status = 3'd1;
    job_start = 1;
    job_desc_addr = 40'h1040;
    job_active = 1;
    job_invalid = 1;
    step();
    if (fault == 50) out_done = 1;
    step();
    if (fault == 46) begin
      aw(40'h30000, 8'd0, 0);
      w_beats(1);
      b_response();
    end
    aw(40'h1040, 8'd0, 0, 1);
    w_beats(1);
    if (fault == 51) job_ev_abort_done = 1;
    step();
    b_response();
    out_done = 1;
    step();
    job_active = 0;
    job_invalid = 0;
    step(2);

    // an abort, then a second one that clears ABORT_DONE before it is set again
    regs_abort = 1;
    step(2);
    job_ev_abort_done = 1;
    step();
    job_abort_done = (fault != 58);
    step(3);
    if (fault == 58) begin
      job_abort_done = 1;
      step();
    end
    regs_abort = 1;
    step();
    job_abort_done = (fault == 59);
    step(2);
    job_ev_abort_done = 1;
    step();
    job_abort_done = 1;
    step(4);
  endtask

  initial begin
    regs_enable = 0;
    job_active = 0;
    job_invalid = 0;
    job_stop = 0;
    job_table = 0;
    job_next_table = 0;
    job_desc_addr = '0;
    job_narrow = 0;
    job_c = 4'd8;
    job_in_base = 40'h10000;
    job_in_pitch = 32'h200;
    job_len = 25'd256;
    job_out_base = 40'h30000;
    job_out_pitch = 32'h100;
    job_tout = 25'd128;
    job_table_base = 40'h2000;
    job_next_table_base = '0;
    job_next_c = '0;
    rows_idle_force_low = 0;
    job_status = '0;
    job_abort_done = 0;
    apb_pwrite = 0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pslverr = 0;
    axi_rready = 0;
    axi_bready = 0;
    axi_rresp = '0;
    axi_rid = '0;
    axi_bid = '0;
    axi_bresp = '0;
    irq = 0;
    fetch_tag_id = '0;
    fetch_tag_ring = '0;
    fetch_tag_slot = '0;
    fetch_tag_word = '0;
    rtn_tag_free_id = '0;
    rtn_fill_ring = '0;
    rtn_fill_slot = '0;
    axi_arid = '0;
    axi_araddr = '0;
    axi_arlen = '0;
    axi_arsize = 3'd6;
    axi_arburst = 2'b01;
    axi_awid = '0;
    axi_awaddr = '0;
    axi_awlen = '0;
    axi_awsize = 3'd6;
    axi_awburst = 2'b01;
    axi_wdata = '0;
    axi_wstrb = '1;
    clear();
    baseline();
    $display("SELFTEST FAULT %0d DONE", fault);
    $finish;
  end
endmodule

module rsy_hbm
  import rsy_tb_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   axi_arvalid,
    output logic                   axi_arready,
    input  logic [RSY_AXI_IDW-1:0] axi_arid,
    input  logic [ RSY_AXI_AW-1:0] axi_araddr,
    input  logic [            7:0] axi_arlen,
    input  logic [            2:0] axi_arsize,
    input  logic [            1:0] axi_arburst,
    output logic                   axi_rvalid,
    input  logic                   axi_rready,
    output logic [RSY_AXI_IDW-1:0] axi_rid,
    output logic [ RSY_AXI_DW-1:0] axi_rdata,
    output logic [            1:0] axi_rresp,
    output logic                   axi_rlast,
    input  logic                   axi_awvalid,
    output logic                   axi_awready,
    input  logic [RSY_AXI_IDW-1:0] axi_awid,
    input  logic [ RSY_AXI_AW-1:0] axi_awaddr,
    input  logic [            7:0] axi_awlen,
    input  logic [            2:0] axi_awsize,
    input  logic [            1:0] axi_awburst,
    input  logic                   axi_wvalid,
    output logic                   axi_wready,
    input  logic [ RSY_AXI_DW-1:0] axi_wdata,
    input  logic [ RSY_AXI_SW-1:0] axi_wstrb,
    input  logic                   axi_wlast,
    output logic                   axi_bvalid,
    input  logic                   axi_bready,
    output logic [RSY_AXI_IDW-1:0] axi_bid,
    output logic [            1:0] axi_bresp
);

  typedef struct {
    bit [6:0] id;
    longint unsigned address;
    int unsigned beats;
    int unsigned sent;
    longint unsigned ready_cycle;
  } read_burst_t;

  typedef struct {
    bit [6:0] id;
    longint unsigned address;
    int unsigned beats;
    int unsigned received;
    bit [1:0] resp;
    int region;
    region_kind_t kind;
    int unsigned queue;
    longint unsigned ready_cycle;
  } write_burst_t;

  typedef struct {
    bit [RSY_AXI_DW-1:0] data;
    bit [RSY_AXI_SW-1:0] strobes;
    bit last;
  } write_beat_t;

  // settings, changed by tests through the tasks below
  int unsigned latency_min = 200;
  int unsigned latency_max = 450;
  int unsigned r_stall_percent = 25;
  int unsigned ar_ready_percent = 80;
  int unsigned aw_ready_percent = 80;
  int unsigned w_ready_percent = 80;
  int unsigned b_latency_max = 40;
  bit check_regions = 1;
  bit trace = 0;

  // statistics
  longint unsigned cycle = 0;
  longint unsigned spectrum_bursts = 0;
  longint unsigned descriptor_bursts = 0;
  longint unsigned r_beats = 0;
  longint unsigned write_bursts = 0;
  longint unsigned w_beats = 0;
  int unsigned max_spectrum_outstanding = 0;
  int unsigned max_write_outstanding = 0;
  int unsigned completion_responses[RSY_QUEUES];
  int unsigned error_responses[RSY_QUEUES];
  // spectrum bursts seen, counted by {address, beats}
  int unsigned burst_log[bit [47:0]];

  rsy_mem memory;
  rsy_rand random;

  read_burst_t reads[$];
  write_burst_t write_address[$];
  write_beat_t write_data[$];
  write_burst_t responses[$];
  int r_current;
  int b_current;
  longint unsigned r_stall_until = 0;
  int unsigned spectrum_outstanding;
  int unsigned write_outstanding;
  bit [127:0] read_id_busy;

  // handshake stability
  bit ar_waiting;
  bit [RSY_AXI_IDW+RSY_AXI_AW+8+3+2-1:0] ar_held;
  bit aw_waiting;
  bit [RSY_AXI_IDW+RSY_AXI_AW+8+3+2-1:0] aw_held;
  bit w_waiting;
  bit [RSY_AXI_DW+RSY_AXI_SW:0] w_held;

  function automatic void set_quick();
    latency_min = 20;
    latency_max = 60;
    r_stall_percent = 10;
  endfunction

  function automatic void set_latency(int unsigned low, int unsigned high);
    latency_min = low;
    latency_max = high;
  endfunction

  function automatic void stall_reads(int unsigned cycles);
    if (cycle + cycles > r_stall_until) r_stall_until = cycle + cycles;
  endfunction

  function automatic void clear_log();
    burst_log.delete();
  endfunction

  function automatic void forget_all();
    reads.delete();
    write_address.delete();
    write_data.delete();
    responses.delete();
    r_current = -1;
    b_current = -1;
    spectrum_outstanding = 0;
    write_outstanding = 0;
    read_id_busy = '0;
    ar_waiting = 0;
    aw_waiting = 0;
    w_waiting = 0;
    r_stall_until = 0;
  endfunction

  initial begin
    memory = shared_memory();
    random = new(plusarg_int("SEED", 1), 7);
    if ($test$plusargs("HBM_QUICK")) set_quick();
    trace = $test$plusargs("HBM_TRACE");
    forget_all();
    axi_arready = 0;
    axi_rvalid = 0;
    axi_rid = '0;
    axi_rdata = '0;
    axi_rresp = '0;
    axi_rlast = 0;
    axi_awready = 0;
    axi_wready = 0;
    axi_bvalid = 0;
    axi_bid = '0;
    axi_bresp = '0;
  end

  // address channels
  function automatic void check_ar();
    longint unsigned address = axi_araddr;
    int unsigned beats = axi_arlen + 1;
    longint unsigned bytes = beats * BEAT_BYTES;
    int region;
    read_burst_t burst;

    if (axi_arburst != RSY_BURST_INCR)
      fail($sformatf("hbm: ARBURST %0d at 0x%0h is not INCR", axi_arburst, address));
    if (axi_arsize != RSY_AXI_SIZE)
      fail($sformatf("hbm: ARSIZE %0d at 0x%0h is not full width", axi_arsize, address));
    if ((address & 4095) + bytes > 4096)
      fail($sformatf("hbm: read 0x%0h of %0d beats crosses 4 KB", address, beats));
    if (read_id_busy[axi_arid]) fail($sformatf("hbm: ARID %0d reused while outstanding", axi_arid));

    if (axi_arid < RSY_TAGS) begin
      if (address % 256 != 0 || beats > RSY_BURST_BEATS)
        fail($sformatf("hbm: spectrum burst 0x%0h of %0d beats has the wrong shape", address, beats
             ));
      spectrum_bursts++;
      spectrum_outstanding++;
      if (spectrum_outstanding > max_spectrum_outstanding)
        max_spectrum_outstanding = spectrum_outstanding;
      if (spectrum_outstanding > RSY_TAGS)
        fail($sformatf("hbm: %0d spectrum bursts outstanding", spectrum_outstanding));
      burst_log[{address[39:0], beats[7:0]}]++;
    end else begin
      if (axi_arid - RSY_DESC_ID_BASE >= RSY_QUEUES || address % 64 != 0 || beats != RSY_DESC_BEATS)
        fail($sformatf(
             "hbm: descriptor read ARID %0d at 0x%0h of %0d beats is malformed",
             axi_arid,
             address,
             beats
             ));
      descriptor_bursts++;
    end

    if (check_regions) begin
      region = memory.find_region(address, bytes);
      if (region < 0)
        fail($sformatf(
             "hbm: read 0x%0h..0x%0h (ARID %0d) outside every readable region",
             address,
             address + bytes - 1,
             axi_arid
             ));
      else if (memory.regions[region].kind == REGION_CAND)
        fail($sformatf("hbm: read 0x%0h from a candidate ring", address));
      else if (axi_arid < RSY_TAGS && memory.regions[region].kind != REGION_SPECTRUM)
        fail($sformatf("hbm: spectrum ARID %0d reads descriptor ring 0x%0h", axi_arid, address));
      else if (axi_arid >= RSY_TAGS && (memory.regions[region].kind != REGION_DESC
               || memory.regions[region].queue != axi_arid - RSY_DESC_ID_BASE))
        fail($sformatf("hbm: descriptor ARID %0d reads 0x%0h outside its ring", axi_arid, address));
    end

    if (trace) $display("[%0d] hbm: AR id %0d 0x%0h len %0d", cycle, axi_arid, address, axi_arlen);
    burst.id = axi_arid;
    burst.address = address;
    burst.beats = beats;
    burst.sent = 0;
    burst.ready_cycle = cycle + random.range(latency_min, latency_max);
    read_id_busy[axi_arid] = 1;
    reads.push_back(burst);
  endfunction

  function automatic void check_aw();
    longint unsigned address = axi_awaddr;
    int unsigned beats = axi_awlen + 1;
    longint unsigned first = address & ~longint'(BEAT_BYTES - 1);
    longint unsigned bytes = first + beats * BEAT_BYTES - address;
    write_burst_t burst;

    if (axi_awburst != RSY_BURST_INCR)
      fail($sformatf("hbm: AWBURST %0d at 0x%0h is not INCR", axi_awburst, address));
    if (axi_awsize != RSY_AXI_SIZE)
      fail($sformatf("hbm: AWSIZE %0d at 0x%0h is not full width", axi_awsize, address));
    if ((first & 4095) + beats * BEAT_BYTES > 4096)
      fail($sformatf("hbm: write 0x%0h of %0d beats crosses 4 KB", address, beats));

    // the region's kind and queue are copied, because a ring moved while the burst is open
    // shifts the region list
    burst.region = memory.find_region(address, bytes);
    if (burst.region >= 0) begin
      burst.kind  = memory.regions[burst.region].kind;
      burst.queue = memory.regions[burst.region].queue;
    end
    if (check_regions) begin
      if (burst.region < 0)
        fail($sformatf(
             "hbm: write 0x%0h..0x%0h (AWID %0d) outside every ring",
             address,
             address + bytes - 1,
             axi_awid
             ));
      else if (memory.regions[burst.region].kind == REGION_SPECTRUM)
        fail($sformatf("hbm: write 0x%0h into a spectrum", address));
      else if (memory.regions[burst.region].queue != axi_awid)
        fail($sformatf(
             "hbm: AWID %0d writes 0x%0h in the ring of queue %0d",
             axi_awid,
             address,
             memory.regions[burst.region].queue
             ));
      else if (memory.regions[burst.region].kind == REGION_DESC
               && (address % 64 != 0 || beats != RSY_DESC_BEATS))
        fail($sformatf("hbm: completion write 0x%0h of %0d beats is malformed", address, beats));
    end

    if (trace) $display("[%0d] hbm: AW id %0d 0x%0h len %0d", cycle, axi_awid, address, axi_awlen);
    burst.id = axi_awid;
    burst.address = address;
    burst.beats = beats;
    burst.received = 0;
    burst.resp = memory.error_resp(memory.write_errors, address, bytes);
    write_address.push_back(burst);
    write_bursts++;
    write_outstanding++;
    if (write_outstanding > max_write_outstanding) max_write_outstanding = write_outstanding;
    if (write_outstanding > RSY_WR_OUTSTANDING)
      fail($sformatf("hbm: %0d write bursts outstanding", write_outstanding));
  endfunction

  // write beats meet their bursts in AW order
  function automatic void apply_writes();
    while (write_address.size() > 0 && write_data.size() > 0) begin
      write_beat_t beat = write_data.pop_front();
      longint unsigned base = write_address[0].address & ~longint'(BEAT_BYTES - 1);
      longint unsigned beat_address = base + write_address[0].received * BEAT_BYTES;
      bit [63:0] line_strobes = '0;
      bit [511:0] line_data = '0;
      bit mapped = write_address[0].region >= 0;
      region_kind_t kind = write_address[0].kind;
      bit last_expected = (write_address[0].received + 1 == write_address[0].beats);

      if (beat.last != last_expected)
        fail($sformatf(
             "hbm: WLAST %0d on beat %0d of a %0d-beat burst at 0x%0h",
             beat.last,
             write_address[0].received,
             write_address[0].beats,
             write_address[0].address
             ));
      if (write_address[0].received == 0 && write_address[0].address > base)
        for (longint unsigned b = 0; b < write_address[0].address - base; b++)
        if (beat.strobes[b]) fail($sformatf("hbm: strobe below AWADDR 0x%0h", base + b));
      if (mapped && kind == REGION_DESC && !(&beat.strobes))
        fail($sformatf("hbm: completion beat at 0x%0h has strobes 0x%0h", beat_address, beat.strobes
             ));
      if (mapped && kind == REGION_CAND)
        for (int group = 0; group < BEAT_BYTES / RSY_REC_BYTES; group++)
        if (beat.strobes[group*RSY_REC_BYTES+:RSY_REC_BYTES] != '0
              && beat.strobes[group*RSY_REC_BYTES+:RSY_REC_BYTES] != '1)
          fail($sformatf(
               "hbm: record beat at 0x%0h has partial record strobes 0x%0h",
               beat_address,
               beat.strobes
               ));

      line_data[8*(beat_address&63)+:RSY_AXI_DW]  = beat.data;
      line_strobes[(beat_address&63)+:RSY_AXI_SW] = beat.strobes;
      // a beat inside an error range is not stored, the rest of the burst is
      if (memory.error_resp(memory.write_errors, beat_address, BEAT_BYTES) == RSY_RESP_OKAY)
        memory.write_line(beat_address, line_data, line_strobes);
      write_address[0].received++;
      w_beats++;

      if (write_address[0].received == write_address[0].beats) begin
        write_burst_t burst = write_address.pop_front();
        burst.ready_cycle = cycle + random.range(1, b_latency_max);
        responses.push_back(burst);
      end
    end
  endfunction

  // the oldest burst of each ID is eligible once its latency has passed
  function automatic int pick_read();
    int candidates[$];
    bit [127:0] seen = '0;
    foreach (reads[i]) begin
      if (!seen[reads[i].id]) begin
        seen[reads[i].id] = 1;
        if (reads[i].ready_cycle <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[random.next()%candidates.size()];
  endfunction

  function automatic int pick_response();
    int candidates[$];
    bit [127:0] seen = '0;
    foreach (responses[i]) begin
      if (!seen[responses[i].id]) begin
        seen[responses[i].id] = 1;
        if (responses[i].ready_cycle <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[random.next()%candidates.size()];
  endfunction

  function automatic void present_read(int index);
    longint unsigned beat_address = reads[index].address + reads[index].sent * BEAT_BYTES;
    bit [511:0] line = memory.read_line(beat_address);
    axi_rvalid <= 1;
    axi_rid <= reads[index].id;
    axi_rdata <= line[8*(beat_address&63)+:RSY_AXI_DW];
    axi_rresp <= memory.error_resp(memory.read_errors, beat_address, BEAT_BYTES);
    axi_rlast <= (reads[index].sent + 1 == reads[index].beats);
  endfunction

  function automatic void check_quiet();
    if (axi_arvalid !== 1'b0 || axi_awvalid !== 1'b0 || axi_wvalid !== 1'b0
        || axi_rready !== 1'b0 || axi_bready !== 1'b0)
      fail($sformatf(
           "hbm: AXI handshake signal high in reset (ar %b aw %b w %b r %b b %b)",
           axi_arvalid,
           axi_awvalid,
           axi_wvalid,
           axi_rready,
           axi_bready
           ));
  endfunction

  // the first edge only clears registers that started at 0 with no falling reset
  bit first_edge_done = 0;

  always @(posedge clk) begin
    if (!rst_n && first_edge_done) check_quiet();
    first_edge_done = 1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forget_all();
      axi_arready <= 0;
      axi_rvalid  <= 0;
      axi_rlast   <= 0;
      axi_awready <= 0;
      axi_wready  <= 0;
      axi_bvalid  <= 0;
    end else begin
      cycle++;

      // read address
      if (ar_waiting && (axi_arvalid !== 1'b1
          || ar_held != {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst}))
        fail("hbm: AR payload changed or ARVALID dropped before ARREADY");
      if (axi_arvalid === 1'b1 && axi_arready) check_ar();
      ar_waiting = (axi_arvalid === 1'b1) && !axi_arready;
      ar_held = {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst};

      // read data
      if (axi_rvalid && axi_rready === 1'b1) begin
        if (trace)
          $display(
              "[%0d] hbm: R id %0d beat %0d of %0d",
              cycle,
              reads[r_current].id,
              reads[r_current].sent,
              reads[r_current].beats
          );
        r_beats++;
        reads[r_current].sent++;
        if (reads[r_current].sent == reads[r_current].beats) begin
          read_id_busy[reads[r_current].id] = 0;
          if (reads[r_current].id < RSY_TAGS) spectrum_outstanding--;
          reads.delete(r_current);
        end
        r_current = -1;
      end
      if (r_current < 0) begin
        int index;
        index = -1;
        if (cycle >= r_stall_until && !random.percent(r_stall_percent)) index = pick_read();
        if (index >= 0) begin
          r_current = index;
          present_read(index);
        end else begin
          axi_rvalid <= 0;
        end
      end

      // write address and data
      if (aw_waiting && (axi_awvalid !== 1'b1
          || aw_held != {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst}))
        fail("hbm: AW payload changed or AWVALID dropped before AWREADY");
      if (axi_awvalid === 1'b1 && axi_awready) check_aw();
      aw_waiting = (axi_awvalid === 1'b1) && !axi_awready;
      aw_held = {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst};

      if (w_waiting && (axi_wvalid !== 1'b1 || w_held != {axi_wdata, axi_wstrb, axi_wlast}))
        fail("hbm: W payload changed or WVALID dropped before WREADY");
      if (axi_wvalid === 1'b1 && axi_wready) begin
        write_beat_t beat;
        beat.data = axi_wdata;
        beat.strobes = axi_wstrb;
        beat.last = axi_wlast;
        write_data.push_back(beat);
      end
      w_waiting = (axi_wvalid === 1'b1) && !axi_wready;
      w_held = {axi_wdata, axi_wstrb, axi_wlast};
      apply_writes();

      // write response
      if (axi_bvalid && axi_bready === 1'b1) begin
        if (responses[b_current].region >= 0 && responses[b_current].kind == REGION_DESC)
          completion_responses[responses[b_current].queue]++;
        if (responses[b_current].resp != RSY_RESP_OKAY && responses[b_current].id < RSY_QUEUES)
          error_responses[responses[b_current].id]++;
        responses.delete(b_current);
        b_current = -1;
        write_outstanding--;
      end
      if (b_current < 0) begin
        int index;
        index = pick_response();
        if (index >= 0) begin
          b_current = index;
          axi_bvalid <= 1;
          axi_bid <= responses[index].id;
          axi_bresp <= responses[index].resp;
        end else begin
          axi_bvalid <= 0;
        end
      end

      axi_arready <= random.percent(ar_ready_percent);
      axi_awready <= random.percent(aw_ready_percent);
      axi_wready  <= random.percent(w_ready_percent);
    end
  end

endmodule

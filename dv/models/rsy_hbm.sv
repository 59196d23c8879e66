module rsy_hbm
  import rsy_tb_pkg::*;
#(
    parameter int unsigned DATA_W = RSY_AXI_DW,
    parameter bit DEDISPERSION = 0,
    parameter int unsigned ROW_TAGS = RSY_TAGS,
    parameter int unsigned WRITE_LIMIT = RSY_WR_OUTSTANDING
) (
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
    output logic [     DATA_W-1:0] axi_rdata,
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
    input  logic [     DATA_W-1:0] axi_wdata,
    input  logic [   DATA_W/8-1:0] axi_wstrb,
    input  logic                   axi_wlast,
    output logic                   axi_bvalid,
    input  logic                   axi_bready,
    output logic [RSY_AXI_IDW-1:0] axi_bid,
    output logic [            1:0] axi_bresp
);

  localparam int unsigned STROBE_W = DATA_W / 8;
  localparam int unsigned BEAT_SIZE = DATA_W / 8;
  localparam bit [2:0] FULL_SIZE = $clog2(DATA_W / 8);

  // ids of the dedispersion engine
  localparam bit [6:0] DD_DESC_ID = 7'd64;
  localparam bit [6:0] DD_TABLE_ID = 7'd65;
  localparam int unsigned DD_BLOCK_BYTES = 512;

  typedef struct {
    bit [6:0] id;
    longint unsigned address;
    int unsigned beats;
    int unsigned sent;
    longint unsigned ready_cycle;
    bit [1:0] forced_resp;
    int error_beat;
  } read_burst_t;

  typedef struct {
    bit [6:0] id;
    longint unsigned address;
    int unsigned beats;
    int unsigned received;
    bit [1:0] resp;
    bit drop_data;
    int region;
    region_kind_t kind;
    int unsigned queue;
    longint unsigned ready_cycle;
  } write_burst_t;

  typedef struct {
    bit [DATA_W-1:0] data;
    bit [STROBE_W-1:0] strobes;
    bit last;
  } write_beat_t;

  // an error placed on the count-th burst from now whose id and address match
  typedef struct {
    int unsigned count;
    bit [1:0] resp;
    int error_beat;
    int unsigned id_low;
    int unsigned id_high;
    longint unsigned address_low;
    longint unsigned address_high;
  } injection_t;

  // settings, changed by tests through the tasks below
  int unsigned latency_min = 200;
  int unsigned latency_max = 450;
  int unsigned r_stall_percent = 25;
  int unsigned ar_ready_percent = 80;
  int unsigned aw_ready_percent = 80;
  int unsigned w_ready_percent = 80;
  int unsigned b_latency_min = 1;
  int unsigned b_latency_max = 40;
  bit check_regions = !DEDISPERSION;
  bit fail_on_4k_cross = 1;
  bit trace = 0;

  // statistics
  longint unsigned cycle = 0;
  longint unsigned spectrum_bursts = 0;
  longint unsigned descriptor_bursts = 0;
  longint unsigned table_bursts = 0;
  longint unsigned r_beats = 0;
  longint unsigned write_bursts = 0;
  longint unsigned w_beats = 0;
  longint unsigned crossing_bursts = 0;
  longint unsigned injected_errors = 0;
  int unsigned max_spectrum_outstanding = 0;
  int unsigned max_write_outstanding = 0;
  int unsigned completion_responses[RSY_QUEUES];
  int unsigned error_responses[RSY_QUEUES];
  // spectrum or row bursts seen, counted by {address, beats}
  int unsigned burst_log[bit [47:0]];

  rsy_mem memory;
  rsy_rand random;

  read_burst_t reads[$];
  write_burst_t write_address[$];
  write_beat_t write_data[$];
  write_burst_t responses[$];
  injection_t read_injections[$];
  injection_t write_injections[$];
  int r_current;
  int b_current;
  longint unsigned r_stall_until = 0;
  longint unsigned b_hold_until = 0;
  int unsigned spectrum_outstanding;
  int unsigned write_outstanding;
  bit [127:0] read_id_busy;

  // handshake stability
  bit ar_waiting;
  bit [RSY_AXI_IDW+RSY_AXI_AW+8+3+2-1:0] ar_held;
  bit aw_waiting;
  bit [RSY_AXI_IDW+RSY_AXI_AW+8+3+2-1:0] aw_held;
  bit w_waiting;
  bit [DATA_W+STROBE_W:0] w_held;

  function automatic void set_quick();
    latency_min = 20;
    latency_max = 60;
    r_stall_percent = 10;
  endfunction

  function automatic void set_latency(int unsigned low, int unsigned high);
    latency_min = low;
    latency_max = high;
  endfunction

  function automatic void set_r_stalls(int unsigned percent);
    r_stall_percent = percent;
  endfunction

  function automatic void set_ready(int unsigned ar_percent, int unsigned aw_percent,
                                    int unsigned w_percent);
    ar_ready_percent = ar_percent;
    aw_ready_percent = aw_percent;
    w_ready_percent  = w_percent;
  endfunction

  function automatic void set_b_latency(int unsigned most, int unsigned least = 1);
    b_latency_min = least;
    b_latency_max = most;
  endfunction

  function automatic void stall_reads(int unsigned cycles);
    if (cycle + cycles > r_stall_until) r_stall_until = cycle + cycles;
  endfunction

  function automatic void hold_responses(int unsigned cycles);
    if (cycle + cycles > b_hold_until) b_hold_until = cycle + cycles;
  endfunction

  function automatic void clear_log();
    burst_log.delete();
  endfunction

  // error on one read burst: the count-th burst accepted from now (1 is the next) with an
  // ARID in id_low..id_high and an address in address_low..address_high-1. A beat of -1 puts
  // resp on every beat, otherwise only on that beat of the burst.
  function automatic void inject_read_error(int unsigned count, bit [1:0] resp, int error_beat = -1,
                                            int unsigned id_low = 0, int unsigned id_high = 127,
                                            longint unsigned address_low = 0,
                                            longint unsigned address_high = '1);
    injection_t injection;
    injection.count = count;
    injection.resp = resp;
    injection.error_beat = error_beat;
    injection.id_low = id_low;
    injection.id_high = id_high;
    injection.address_low = address_low;
    injection.address_high = address_high;
    read_injections.push_back(injection);
  endfunction

  // error B on one write burst, chosen as above. Its beats are not stored.
  function automatic void inject_write_error(int unsigned count, bit [1:0] resp,
                                             longint unsigned address_low = 0,
                                             longint unsigned address_high = '1);
    injection_t injection;
    injection.count = count;
    injection.resp = resp;
    injection.error_beat = -1;
    injection.id_low = 0;
    injection.id_high = 127;
    injection.address_low = address_low;
    injection.address_high = address_high;
    write_injections.push_back(injection);
  endfunction

  function automatic void clear_injections();
    read_injections.delete();
    write_injections.delete();
  endfunction

  // the first matching injection that counts down to zero on this burst, or -1
  function automatic int take_injection(ref injection_t injections[$], input int unsigned id,
                                        longint unsigned address);
    foreach (injections[i]) begin
      if (id >= injections[i].id_low && id <= injections[i].id_high
          && address >= injections[i].address_low && address < injections[i].address_high) begin
        if (injections[i].count <= 1) return i;
        injections[i].count--;
      end
    end
    return -1;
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
    b_hold_until = 0;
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

  function automatic bit crosses_4k(longint unsigned first, longint unsigned bytes);
    return (first & 4095) + bytes > 4096;
  endfunction

  // burst shapes and ids of the dedispersion engine
  function automatic void check_ar_dedispersion(longint unsigned address, int unsigned beats);
    longint unsigned bytes = beats * BEAT_SIZE;
    if (address / DD_BLOCK_BYTES != (address + bytes - 1) / DD_BLOCK_BYTES)
      fail($sformatf("hbm: read 0x%0h of %0d beats leaves its 512-byte block", address, beats));
    if (axi_arid < ROW_TAGS) begin
      if (read_id_busy[axi_arid])
        fail($sformatf("hbm: ARID %0d reused while outstanding", axi_arid));
      spectrum_bursts++;
      spectrum_outstanding++;
      if (spectrum_outstanding > max_spectrum_outstanding)
        max_spectrum_outstanding = spectrum_outstanding;
      if (spectrum_outstanding > ROW_TAGS)
        fail($sformatf("hbm: %0d row bursts outstanding", spectrum_outstanding));
      burst_log[{address[39:0], beats[7:0]}]++;
    end else if (axi_arid == DD_DESC_ID) begin
      if (read_id_busy[axi_arid]) fail("hbm: second descriptor read outstanding");
      if (address % 64 != 0 || bytes != 64)
        fail($sformatf("hbm: descriptor read at 0x%0h of %0d beats is malformed", address, beats
             ));
      descriptor_bursts++;
    end else if (axi_arid == DD_TABLE_ID) begin
      table_bursts++;
    end else begin
      fail($sformatf("hbm: ARID %0d at 0x%0h is not a row, table or descriptor id", axi_arid,
                     address));
    end
  endfunction

  // address channels
  function automatic void check_ar();
    longint unsigned address = axi_araddr;
    int unsigned beats = axi_arlen + 1;
    longint unsigned bytes = beats * BEAT_SIZE;
    int region;
    int injection;
    read_burst_t burst;

    burst.forced_resp = RSY_RESP_OKAY;
    burst.error_beat = -1;
    if (axi_arburst != RSY_BURST_INCR)
      fail($sformatf("hbm: ARBURST %0d at 0x%0h is not INCR", axi_arburst, address));
    if (axi_arsize != FULL_SIZE)
      fail($sformatf("hbm: ARSIZE %0d at 0x%0h is not full width", axi_arsize, address));
    if (crosses_4k(address, bytes)) begin
      crossing_bursts++;
      burst.forced_resp = RSY_RESP_DECERR;
      if (fail_on_4k_cross)
        fail($sformatf("hbm: read 0x%0h of %0d beats crosses 4 KB", address, beats));
    end

    if (DEDISPERSION) begin
      check_ar_dedispersion(address, beats);
    end else begin
      if (read_id_busy[axi_arid])
        fail($sformatf("hbm: ARID %0d reused while outstanding", axi_arid));
      if (axi_arid < RSY_TAGS) begin
        if (address % 256 != 0 || beats > RSY_BURST_BEATS)
          fail($sformatf("hbm: spectrum burst 0x%0h of %0d beats has the wrong shape", address,
                         beats));
        spectrum_bursts++;
        spectrum_outstanding++;
        if (spectrum_outstanding > max_spectrum_outstanding)
          max_spectrum_outstanding = spectrum_outstanding;
        if (spectrum_outstanding > RSY_TAGS)
          fail($sformatf("hbm: %0d spectrum bursts outstanding", spectrum_outstanding));
        burst_log[{address[39:0], beats[7:0]}]++;
      end else begin
        if (axi_arid - RSY_DESC_ID_BASE >= RSY_QUEUES || address % 64 != 0
            || beats != RSY_DESC_BEATS)
          fail($sformatf(
               "hbm: descriptor read ARID %0d at 0x%0h of %0d beats is malformed",
               axi_arid,
               address,
               beats
               ));
        descriptor_bursts++;
      end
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

    injection = take_injection(read_injections, axi_arid, address);
    if (injection >= 0) begin
      burst.forced_resp = read_injections[injection].resp;
      burst.error_beat  = read_injections[injection].error_beat;
      read_injections.delete(injection);
      injected_errors++;
      if (trace)
        $display("[%0d] hbm: resp %0d injected on read id %0d 0x%0h", cycle, burst.forced_resp,
                 axi_arid, address);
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
    longint unsigned first = address & ~longint'(BEAT_SIZE - 1);
    longint unsigned bytes = first + beats * BEAT_SIZE - address;
    int injection;
    write_burst_t burst;

    burst.drop_data = 0;
    if (axi_awburst != RSY_BURST_INCR)
      fail($sformatf("hbm: AWBURST %0d at 0x%0h is not INCR", axi_awburst, address));
    if (axi_awsize != FULL_SIZE)
      fail($sformatf("hbm: AWSIZE %0d at 0x%0h is not full width", axi_awsize, address));
    if (crosses_4k(first, beats * BEAT_SIZE)) begin
      crossing_bursts++;
      burst.drop_data = 1;
      if (fail_on_4k_cross)
        fail($sformatf("hbm: write 0x%0h of %0d beats crosses 4 KB", address, beats));
    end
    if (DEDISPERSION) begin
      if (first / DD_BLOCK_BYTES != (first + beats * BEAT_SIZE - 1) / DD_BLOCK_BYTES)
        fail($sformatf("hbm: write 0x%0h of %0d beats leaves its 512-byte block", address, beats
             ));
      if (axi_awid != 0) fail($sformatf("hbm: AWID %0d at 0x%0h is not 0", axi_awid, address));
    end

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
    if (burst.drop_data) burst.resp = RSY_RESP_DECERR;
    injection = take_injection(write_injections, axi_awid, address);
    if (injection >= 0) begin
      burst.resp = write_injections[injection].resp;
      burst.drop_data = 1;
      write_injections.delete(injection);
      injected_errors++;
      if (trace)
        $display("[%0d] hbm: resp %0d injected on write 0x%0h", cycle, burst.resp, address);
    end
    write_address.push_back(burst);
    write_bursts++;
    write_outstanding++;
    if (write_outstanding > max_write_outstanding) max_write_outstanding = write_outstanding;
    if (write_outstanding > WRITE_LIMIT)
      fail($sformatf("hbm: %0d write bursts outstanding", write_outstanding));
  endfunction

  // write beats meet their bursts in AW order
  function automatic void apply_writes();
    while (write_address.size() > 0 && write_data.size() > 0) begin
      write_beat_t beat = write_data.pop_front();
      longint unsigned base = write_address[0].address & ~longint'(BEAT_SIZE - 1);
      longint unsigned beat_address = base + write_address[0].received * BEAT_SIZE;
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
        for (int group = 0; group < BEAT_SIZE / RSY_REC_BYTES; group++)
        if (beat.strobes[group*RSY_REC_BYTES+:RSY_REC_BYTES] != '0
              && beat.strobes[group*RSY_REC_BYTES+:RSY_REC_BYTES] != '1)
          fail($sformatf(
               "hbm: record beat at 0x%0h has partial record strobes 0x%0h",
               beat_address,
               beat.strobes
               ));

      line_data[8*(beat_address&63)+:DATA_W] = beat.data;
      line_strobes[(beat_address&63)+:STROBE_W] = beat.strobes;
      // a beat inside an error range is not stored, the rest of the burst is
      if (!write_address[0].drop_data
          && memory.error_resp(memory.write_errors, beat_address, BEAT_SIZE) == RSY_RESP_OKAY)
        memory.write_line(beat_address, line_data, line_strobes);
      write_address[0].received++;
      w_beats++;

      if (write_address[0].received == write_address[0].beats) begin
        write_burst_t burst = write_address.pop_front();
        burst.ready_cycle = cycle + random.range(b_latency_min, b_latency_max);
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
    longint unsigned beat_address = reads[index].address + reads[index].sent * BEAT_SIZE;
    bit [511:0] line = memory.read_line(beat_address);
    bit [1:0] resp = memory.error_resp(memory.read_errors, beat_address, BEAT_SIZE);
    if (reads[index].forced_resp != RSY_RESP_OKAY
        && (reads[index].error_beat < 0 || reads[index].error_beat == reads[index].sent))
      resp = reads[index].forced_resp;
    axi_rvalid <= 1;
    axi_rid <= reads[index].id;
    axi_rdata <= line[8*(beat_address&63)+:DATA_W];
    axi_rresp <= resp;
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
          if (reads[r_current].id < (DEDISPERSION ? ROW_TAGS : RSY_TAGS)) spectrum_outstanding--;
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
        index = (cycle >= b_hold_until) ? pick_response() : -1;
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

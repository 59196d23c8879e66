module rsy_dd_fetch_tb;
  `include "rsy_dd_params.vh"

  localparam int R = RSY_DD_R;
  localparam int LOG2R = RSY_DD_LOG2R;
  localparam int AW = RSY_DD_AXI_AW;
  localparam int DW = RSY_DD_AXI_DW;
  localparam int BB = RSY_DD_BEAT_BYTES;
  localparam int BS = RSY_DD_LOG2_BEAT_S16 + 1;
  localparam int BURST = RSY_DD_BURST_BEATS;
  localparam int BW = RSY_DD_BURST_W;
  localparam int LW = RSY_DD_LANE_W;
  localparam int TAGS = RSY_DD_RD_TAGS;
  localparam int TW = RSY_DD_TAG_W;
  localparam int S = RSY_DD_BEAT_S16;
  localparam int CMAX = RSY_DD_C_LOG2_MAX;
  localparam longint WATCHDOG = 400000;

  typedef struct {
    longint addr;
    int beats;
    bit first;
    int word;
    int lane;
  } burst_t;

  typedef struct {
    int job;
    longint addr;
    int beats;
  } tburst_t;

  typedef struct {
    longint in_base;
    longint table_base;
    longint pitch;
    int len;
    int tout;
    int c;
    int s;
    int k;
    bit narrow;
    bit use_table;
    bit invalid;
    bit early;
    int error_beat;
    int stop_after;
  } job_t;

  typedef struct {
    int tag;
    longint due;
  } rret_t;

  typedef struct {
    int job;
    longint addr;
    int beats;
    longint due;
  } tret_t;

  // ports
  logic clk = 1'b0;
  logic rst_n;
  logic axi_arvalid;
  logic axi_arready;
  logic [RSY_DD_AXI_IDW-1:0] axi_arid;
  logic [AW-1:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic job_start;
  logic job_active;
  logic job_invalid;
  logic job_stop;
  logic [AW-1:0] job_in_base;
  logic [AW-1:0] job_table_base;
  logic [RSY_DD_PITCH_W-1:0] job_in_pitch;
  logic [RSY_DD_LEN_W-1:0] job_len;
  logic [RSY_DD_LEN_W-1:0] job_tout;
  logic [3:0] job_c;
  logic [3:0] job_s;
  logic [RSY_DD_K_W-1:0] job_k;
  logic job_narrow;
  logic job_table;
  logic job_next_table;
  logic [AW-1:0] job_next_table_base;
  logic [3:0] job_next_c;
  logic job_next_discard;
  logic job_next_wait;
  logic job_desc_req;
  logic [AW-1:0] job_desc_addr_req;
  logic rtn_tag_free;
  logic [TW-1:0] rtn_tag_free_id;
  logic rtn_table_valid;
  logic [DW-1:0] rtn_table_data;
  logic [1:0] rtn_table_resp;
  logic rtn_table_last;
  logic [R-1:0] tree_slot_free;
  logic fetch_desc_ack;
  logic fetch_tag_valid;
  logic [TW-1:0] fetch_tag_id;
  logic [RSY_DD_ROW_W-1:0] fetch_tag_ring;
  logic [RSY_DD_SLOT_W-1:0] fetch_tag_slot;
  logic [BW-1:0] fetch_tag_word;
  logic [R-1:0] fetch_stream_valid;
  logic [R*BW-1:0] fetch_stream_word;
  logic [R*LW-1:0] fetch_stream_lane;
  logic fetch_range;
  logic fetch_table_error;
  logic fetch_rows_idle;
  logic fetch_idle;

  always #1 clk = !clk;

  rsy_dd_fetch u_dut (.*);

  // bench state
  string test_name;
  int errors;
  longint cycle;
  int ready_pct;
  int free_pct;
  int lat_min;
  int lat_max;
  bit desc_traffic;
  byte unsigned memory[longint];

  burst_t exp_burst[R][$];
  tburst_t exp_table[$];
  int slot_next[R];
  int run_job_id;
  int next_job_id;
  bit ended;
  longint stop_cycle;
  longint start_cycle;
  longint first_offer;
  int ar_lost;
  int row_accepts;
  int range_seen;
  int table_error_seen;
  longint table_error_cycle;
  int desc_acks;
  int desc_sent;
  longint rate_first;
  longint rate_last;

  // memory and ring model
  rret_t row_ret[$];
  tret_t tab_ret[$];
  bit landed[int];
  int ring_fifo[R][$];
  int burst_count;
  int tag_burst[int];
  int job_error_beat[int];
  int job_first_beat[int];
  int rows_out;
  int table_out_job[int];
  longint discard_cycle[int];
  bit early_home[int];
  bit hold_early;
  longint offer_start;

  // The held table read waits in the cycle before every discard, and now and then while a
  // held descriptor is kept, as for a DESC_TAIL write that withdraws nothing.
  logic wait_discard;
  logic wait_kept;
  int waits_kept;
  int late_offers;

  assign job_next_wait = wait_discard || wait_kept;

  always @(posedge clk) begin
    wait_kept <= rst_n && job_next_table && !job_start && ($urandom_range(0, 99) < 8);
    if (wait_kept && job_next_table) waits_kept++;
  end

  function automatic void fail(string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
  end

  // expected bursts of a stream: first to last beat, cut at 512-byte blocks
  function automatic void push_stream(int ring, longint first_byte, longint bytes, int b);
    longint beat;
    longint last;
    longint block_end;
    burst_t burst;
    bit first;

    beat = first_byte >> BS;
    last = (first_byte + bytes - 1) >> BS;
    first = 1'b1;
    while (beat <= last) begin
      block_end = beat | (BURST - 1);
      if (block_end > last) block_end = last;
      burst.addr = beat << BS;
      burst.beats = int'(block_end - beat + 1);
      burst.first = first;
      burst.word = int'((first_byte % 512) / BB);
      burst.lane = int'((first_byte % BB) / b);
      exp_burst[ring].push_back(burst);
      first = 1'b0;
      beat = block_end + 1;
    end
  endfunction

  function automatic int table_entry(job_t job, int row);
    longint addr;
    addr = job.table_base + 2 * row;
    return int'(memory[addr]) | (int'(memory[addr+1]) << 8);
  endfunction

  // expected reads of a job from the specification's formulas; returns the RANGE group or -1
  function automatic int expect_job(job_t job);
    int groups;
    int window;
    int b;
    int range_group;
    int g, i, m, j, row, start;
    longint first_byte;

    for (int ring = 0; ring < R; ring++) exp_burst[ring].delete();
    if (job.invalid) return -1;
    groups = 1 << (job.c - LOG2R);
    window = job.tout + (1 << job.k) - 1;
    b = job.narrow ? 1 : 2;
    range_group = -1;
    for (int q = 0; q < groups && range_group < 0; q++) begin
      for (int p = 0; p < R; p++) begin
        g = q * (R >> job.k) + (p >> job.k);
        i = p % (1 << job.k);
        m = g >> job.s;
        j = g % (1 << job.s);
        row = (m * (1 << job.k) + i) * (1 << job.s) + j;
        start = i * j + (job.use_table ? table_entry(job, row) : 0);
        if (job.use_table && start + window > job.len) range_group = q;
      end
    end
    for (int q = 0; q < groups && (range_group < 0 || q < range_group); q++) begin
      for (int p = 0; p < R; p++) begin
        g = q * (R >> job.k) + (p >> job.k);
        i = p % (1 << job.k);
        m = g >> job.s;
        j = g % (1 << job.s);
        row = (m * (1 << job.k) + i) * (1 << job.s) + j;
        start = i * j + (job.use_table ? table_entry(job, row) : 0);
        first_byte = job.in_base + longint'(row) * job.pitch + longint'(start) * b;
        first_byte = first_byte % (64'd1 << AW);
        push_stream(p, first_byte, longint'(window) * b, b);
      end
    end
    return range_group;
  endfunction

  // expected table bursts, whole table
  function automatic void expect_table(job_t job, int id, bit first_only);
    longint beat;
    longint last;
    longint block_end;
    tburst_t burst;

    beat = job.table_base >> BS;
    last = (job.table_base + 2 * (64'd1 << job.c) - 1) >> BS;
    while (beat <= last) begin
      block_end = beat | (BURST - 1);
      if (block_end > last) block_end = last;
      burst.job = id;
      burst.addr = beat << BS;
      burst.beats = int'(block_end - beat + 1);
      exp_table.push_back(burst);
      if (first_only) break;
      beat = block_end + 1;
    end
  endfunction

  function automatic bit table_left(int id);
    foreach (exp_table[n]) if (exp_table[n].job == id) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void drop_table(int id);
    int n;
    n = 0;
    while (n < exp_table.size()) begin
      if (exp_table[n].job == id) exp_table.delete(n);
      else n++;
    end
  endfunction

  function automatic bit rows_left();
    for (int ring = 0; ring < R; ring++) if (exp_burst[ring].size() != 0) return 1'b1;
    return 1'b0;
  endfunction

  // AR channel monitor
  logic offered_q;
  logic [AW-1:0] desc_addr_seen;

  always @(posedge clk) if (job_desc_req) desc_addr_seen <= job_desc_addr_req;

  always @(posedge clk) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= axi_arvalid && !axi_arready;
      if (axi_arvalid && !offered_q) offer_start = cycle;
      // cycles before the first row AR in which the memory or a descriptor read held the channel
      if (first_offer < 0 && cycle >= start_cycle &&
          ((axi_arvalid && !axi_arready) ||
           (axi_arvalid && !offered_q && axi_arid == RSY_DD_DESC_ID))) begin
        ar_lost++;
      end
      if (axi_arvalid && !offered_q && axi_arid < TAGS) begin
        if (first_offer < 0) first_offer = cycle;
        if (stop_cycle >= 0 && cycle > stop_cycle) fail("row AR offered after job_stop");
        if (ended) fail("row AR offered outside a job");
      end
      if (fetch_stream_valid != '0) begin
        int ring;
        ring = -1;
        for (int p = 0; p < R; p++) if (fetch_stream_valid[p]) ring = p;
        if (!(axi_arvalid && !offered_q && axi_arid < TAGS)) begin
          fail("stream start without a new row AR");
        end else if (exp_burst[ring].size() == 0) begin
          fail($sformatf("stream start on ring %0d with no stream expected", ring));
        end else begin
          burst_t want;
          want = exp_burst[ring][0];
          if (!want.first || want.addr != longint'(axi_araddr)) begin
            fail($sformatf("ring %0d stream start at %h, expected burst %h first %0d", ring,
                           axi_araddr, want.addr, want.first));
          end
          if (fetch_stream_word[ring*BW+:BW] != want.word[BW-1:0] ||
              fetch_stream_lane[ring*LW+:LW] != want.lane[LW-1:0]) begin
            fail($sformatf("ring %0d stream word %0d lane %0d, expected %0d %0d", ring,
                           fetch_stream_word[ring*BW+:BW], fetch_stream_lane[ring*LW+:LW],
                           want.word, want.lane));
          end
        end
      end
      if (axi_arvalid && axi_arready) begin
        if (axi_arid < TAGS) begin
          int ring;
          burst_t want;
          ring = fetch_tag_ring;
          if (!fetch_tag_valid || fetch_tag_id != axi_arid[TW-1:0]) fail("row AR without its tag");
          if (exp_burst[ring].size() == 0) begin
            fail($sformatf("unexpected row burst %h len %0d on ring %0d", axi_araddr, axi_arlen,
                           ring));
          end else begin
            want = exp_burst[ring].pop_front();
            if (want.addr != longint'(axi_araddr) || want.beats != int'(axi_arlen) + 1) begin
              fail($sformatf("ring %0d burst %h len %0d, expected %h len %0d", ring, axi_araddr,
                             int'(axi_arlen) + 1, want.addr, want.beats));
            end
          end
          if (int'(fetch_tag_slot) != slot_next[ring]) begin
            fail($sformatf("ring %0d slot %0d, expected %0d", ring, fetch_tag_slot,
                           slot_next[ring]));
          end
          slot_next[ring] = (slot_next[ring] + 1) % 8;
          row_accepts++;
          if (rate_first < 0) rate_first = cycle;
          rate_last = cycle;
          burst_count++;
          tag_burst[int'(axi_arid)] = burst_count;
          landed[burst_count] = 1'b0;
          ring_fifo[ring].push_back(burst_count);
          row_ret.push_back('{int'(axi_arid), cycle + longint'($urandom_range(lat_min, lat_max))});
          rows_out++;
        end else if (axi_arid == RSY_DD_TABLE_ID) begin
          int owner;
          int index;
          owner = -1;
          foreach (exp_table[n]) begin
            if (owner < 0 && exp_table[n].addr == longint'(axi_araddr)) begin
              owner = exp_table[n].job;
              index = n;
            end
          end
          if (owner < 0) begin
            fail($sformatf("unexpected table burst %h len %0d", axi_araddr, int'(axi_arlen) + 1));
          end else begin
            // a discarded descriptor's burst goes out only if it was first offered in the
            // cycle of the wait before the discard or earlier
            if (discard_cycle.exists(owner) && offer_start >= discard_cycle[owner]) begin
              fail("table burst of a discarded descriptor offered after the discard");
            end
            if (discard_cycle.exists(owner) && offer_start == discard_cycle[owner] - 1) late_offers++;
            if (exp_table[index].beats != int'(axi_arlen) + 1) begin
              fail($sformatf("table burst %h len %0d, expected %0d", axi_araddr,
                             int'(axi_arlen) + 1, exp_table[index].beats));
            end
            for (int n = 0; n < index; n++) begin
              if (exp_table[n].job == owner) fail("table bursts out of order");
            end
            exp_table.delete(index);
            tab_ret.push_back('{owner, longint'(axi_araddr), int'(axi_arlen) + 1,
                                cycle + longint'($urandom_range(lat_min, lat_max))});
            if (!table_out_job.exists(owner)) table_out_job[owner] = 0;
            table_out_job[owner]++;
          end
        end else if (axi_arid == RSY_DD_DESC_ID) begin
          // the request may have been withdrawn once the AR was offered
          if (!(job_desc_req && axi_araddr == job_desc_addr_req) && axi_araddr != desc_addr_seen)
            fail("descriptor AR not requested");
        end
      end
    end
  end

  // row returns free their tags, one a cycle
  always @(posedge clk) begin
    int pick;
    rtn_tag_free <= 1'b0;
    pick = -1;
    foreach (row_ret[n]) if (pick < 0 && row_ret[n].due <= cycle) pick = n;
    if (rst_n && pick >= 0) begin
      rtn_tag_free <= 1'b1;
      rtn_tag_free_id <= TW'(row_ret[pick].tag);
      landed[tag_burst[row_ret[pick].tag]] = 1'b1;
      row_ret.delete(pick);
      rows_out--;
    end
  end

  // table bursts return in order, one beat a cycle
  int tab_beat;

  always @(posedge clk) begin
    rtn_table_valid <= 1'b0;
    rtn_table_last <= 1'b0;
    rtn_table_resp <= RSY_DD_RESP_OKAY;
    if (rst_n && tab_ret.size() != 0 && tab_ret[0].due <= cycle && $urandom_range(0, 3) != 0) begin
      longint addr;
      int index;
      addr = tab_ret[0].addr + longint'(tab_beat) * BB;
      for (int n = 0; n < BB; n++) begin
        rtn_table_data[n*8+:8] <= memory.exists(addr + n) ? memory[addr+n] : 8'h5a;
      end
      index = int'((addr >> BS) - job_first_beat[tab_ret[0].job]);
      if (job_error_beat.exists(tab_ret[0].job) && job_error_beat[tab_ret[0].job] == index) begin
        rtn_table_resp <= RSY_DD_RESP_SLVERR;
      end
      rtn_table_valid <= 1'b1;
      tab_beat++;
      if (tab_beat == tab_ret[0].beats) begin
        rtn_table_last <= 1'b1;
        table_out_job[tab_ret[0].job]--;
        tab_ret.pop_front();
        tab_beat = 0;
      end
    end
  end

  // the reader leaves landed slots in order
  always @(posedge clk) begin
    tree_slot_free <= '0;
    for (int ring = 0; ring < R; ring++) begin
      // the reader forgets the rings at every start
      if (job_start) ring_fifo[ring].delete();
      if (rst_n && ring_fifo[ring].size() != 0 && landed[ring_fifo[ring][0]] &&
          $urandom_range(0, 99) < free_pct) begin
        tree_slot_free[ring] <= 1'b1;
        void'(ring_fifo[ring].pop_front());
      end
    end
  end

  // memory side ready
  always @(posedge clk) axi_arready <= ($urandom_range(0, 99) < ready_pct);

  // descriptor requests in the background
  initial begin
    job_desc_req = 1'b0;
    job_desc_addr_req = '0;
    @(posedge rst_n);
    forever begin
      repeat ($urandom_range(5, 100)) @(posedge clk);
      if (desc_traffic) begin
        longint wait_cycles;
        job_desc_req <= 1'b1;
        job_desc_addr_req <= AW'(64'h00_8000_0000 + 64 * $urandom_range(0, 1023));
        desc_sent++;
        wait_cycles = 0;
        do begin
          @(posedge clk);
          wait_cycles++;
        end while (!fetch_desc_ack);
        if (ready_pct == 100 && wait_cycles > 3) fail("descriptor read waited behind other reads");
        desc_acks++;
        job_desc_req <= 1'b0;
      end
    end
  end

  // outstanding reads against the idle flags
  always @(posedge clk) begin
    if (rst_n) begin
      int table_out;
      table_out = 0;
      foreach (table_out_job[n]) table_out += table_out_job[n];
      if (fetch_idle && (rows_out != 0 || table_out != 0)) begin
        fail("fetch_idle with a read outstanding");
      end
      if (fetch_rows_idle && rows_out != 0) fail("fetch_rows_idle with a row read outstanding");
      if (fetch_rows_idle && table_out_job.exists(run_job_id) && table_out_job[run_job_id] != 0 &&
          !ended) begin
        fail("fetch_rows_idle with a table read of the running job outstanding");
      end
      if (fetch_range) range_seen++;
      if (fetch_table_error) begin
        table_error_seen++;
        table_error_cycle = cycle;
      end
    end
  end

  // stimulus helpers
  function automatic job_t random_job(int id, bit with_table, int cmax);
    job_t job;
    int b;
    int extra;
    job.c = $urandom_range(LOG2R, cmax);
    job.k = $urandom_range(1, LOG2R);
    job.s = with_table ? 0 : $urandom_range(0, job.c - job.k);
    job.narrow = $urandom_range(0, 1);
    job.use_table = with_table;
    job.invalid = 1'b0;
    job.early = 1'b0;
    job.error_beat = -1;
    job.stop_after = -1;
    job.tout = S * $urandom_range(1, 12);
    extra = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 300);
    job.len = job.tout + ((1 << job.k) - 1) * (1 << job.s) + extra;
    b = job.narrow ? 1 : 2;
    job.pitch = ((longint'(job.len) * b + 63) / 64) * 64 + 64 * $urandom_range(0, 3);
    job.in_base = (longint'($urandom()) << 6) + (longint'($urandom_range(0, 255)) << 32);
    job.in_base = job.in_base % (64'd1 << 39);
    job.table_base = 64'h40_0000_0000 + longint'(id) * 64'h10000 + 64 * $urandom_range(0, 15);
    if (with_table) begin
      // offsets up to the slack keep every window inside its row
      for (int row = 0; row < (1 << job.c); row++) begin
        int offset;
        offset = $urandom_range(0, job.len - job.tout - (1 << job.k) + 1);
        memory[job.table_base + 2 * row] = offset[7:0];
        memory[job.table_base + 2 * row + 1] = offset[15:8];
      end
    end
    return job;
  endfunction

  function automatic void set_entry(job_t job, int row, int offset);
    memory[job.table_base + 2 * row] = offset[7:0];
    memory[job.table_base + 2 * row + 1] = offset[15:8];
  endfunction

  task automatic preview(job_t job, int id);
    expect_table(job, id, 1'b1);
    if (job.error_beat >= 0) job_error_beat[id] = job.error_beat;
    job_first_beat[id] = int'(job.table_base >> BS);
    job_next_table_base <= AW'(job.table_base);
    job_next_c <= 4'(job.c);
    job_next_table <= 1'b1;
  endtask

  // one job from start to its end, with the next job's preview part way through
  task automatic run_job(job_t job, int id, bit has_next, job_t next, int next_id,
                         bit discard_first);
    int range_group;
    int lat;
    bit stopped;
    bit previewed;
    longint limit;

    range_group = expect_job(job);
    $display("job %0d: c %0d k %0d s %0d T %0d L %0d tab %0d pre %0d stop %0d inv %0d err %0d %0d",
             id, job.c, job.k, job.s, job.tout, job.len, job.use_table, job.early, job.stop_after,
             job.invalid, job.error_beat, range_group);
    if (job.use_table && !job.early && !job.invalid) begin
      expect_table(job, id, 1'b0);
      job_first_beat[id] = int'(job.table_base >> BS);
    end else if (job.use_table && !job.invalid) begin
      // the first burst was read ahead, the rest is read during the job
      tburst_t first[$];
      longint rest_base;
      int first_beats;
      first_beats = BURST - int'((job.table_base % 512) / BB);
      rest_base = job.table_base + longint'(first_beats) * BB;
      if (rest_base < job.table_base + 2 * (64'd1 << job.c)) begin
        tburst_t burst;
        longint beat, last, block_end;
        beat = rest_base >> BS;
        last = (job.table_base + 2 * (64'd1 << job.c) - 1) >> BS;
        while (beat <= last) begin
          block_end = beat | (BURST - 1);
          if (block_end > last) block_end = last;
          burst.job = id;
          burst.addr = beat << BS;
          burst.beats = int'(block_end - beat + 1);
          exp_table.push_back(burst);
          beat = block_end + 1;
        end
      end
    end
    if (job.error_beat >= 0) job_error_beat[id] = job.error_beat;
    for (int ring = 0; ring < R; ring++) slot_next[ring] = 0;
    stop_cycle = -1;
    first_offer = -1;
    row_accepts = 0;
    range_seen = 0;
    table_error_seen = 0;
    table_error_cycle = -1;

    // start
    @(posedge clk);
    job_in_base <= AW'(job.in_base);
    job_table_base <= AW'(job.table_base);
    job_in_pitch <= 32'(job.pitch);
    job_len <= 25'(job.len);
    job_tout <= 25'(job.tout);
    job_c <= 4'(job.c);
    job_s <= 4'(job.s);
    job_k <= 3'(job.k);
    job_narrow <= job.narrow;
    job_table <= job.use_table;
    job_invalid <= job.invalid;
    job_start <= 1'b1;
    job_active <= 1'b1;
    job_stop <= 1'b0;
    start_cycle = cycle + 1;
    ar_lost = 0;
    @(posedge clk);
    job_start <= 1'b0;
    if ($urandom_range(0, 1)) job_next_table <= 1'b0;
    @(posedge clk);
    job_next_table <= 1'b0;
    run_job_id = id;
    ended = 1'b0;

    // run until every expected read is issued and back, or until a stop
    stopped = 1'b0;
    previewed = 1'b0;
    limit = cycle + WATCHDOG;
    while (1) begin
      @(posedge clk);
      if (cycle > limit) begin
        fail($sformatf("job %0d did not finish: rows left %0d, table left %0d, idle %0d, stop %0d",
                       id, rows_left(), table_left(id), fetch_rows_idle, stopped));
        break;
      end
      if (!previewed && has_next && (row_accepts > 4 || cycle > start_cycle + 30)) begin
        previewed = 1'b1;
        if (discard_first) begin
          job_t dummy;
          dummy = next;
          dummy.table_base = next.table_base + 64'h8000;
          preview(dummy, 1000 + next_id);
          // often in the first cycles, while the first table burst is being requested
          repeat ($urandom_range(0, 1) ? $urandom_range(0, 4) : $urandom_range(0, 40)) @(posedge clk);
          // the discard shows in the cycle after the wait, which is the one after this
          discard_cycle[1000 + next_id] = cycle + 2;
          wait_discard <= 1'b1;
          @(posedge clk);
          wait_discard <= 1'b0;
          job_next_discard <= 1'b1;
          job_next_table <= 1'b0;
          @(posedge clk);
          job_next_discard <= 1'b0;
          if (discard_cycle[1000 + next_id] != cycle) fail("discard cycle mistaken");
          // no descriptor is held again before the abort has finished
          repeat ($urandom_range(2, 20)) @(posedge clk);
        end
        if (next.early) preview(next, next_id);
      end
      if (!stopped && job.stop_after >= 0 && row_accepts >= job.stop_after) begin
        stopped = 1'b1;
        job_stop <= 1'b1;
        stop_cycle = cycle + 1;
      end
      if (!stopped && (range_seen != 0 || table_error_seen != 0)) begin
        stopped = 1'b1;
        repeat ($urandom_range(0, 2)) @(posedge clk);
        job_stop <= 1'b1;
        stop_cycle = cycle + 1;
      end
      if (!stopped && !rows_left() && !table_left(id) && fetch_rows_idle && rows_out == 0 &&
          (previewed || !has_next) && cycle > start_cycle + 8) begin
        break;
      end
      if (stopped && fetch_rows_idle && rows_out == 0 && (previewed || !has_next) &&
          cycle > stop_cycle + 2) begin
        break;
      end
    end
    repeat (4) @(posedge clk);

    // end checks
    if (!stopped && range_group < 0 && !job.invalid) begin
      lat = int'(first_offer - start_cycle) - ar_lost;
      $display({"job %0d: c %0d k %0d s %0d table %0d narrow %0d: first row AR after %0d cycles,",
                " %0d more held by other reads"},
               id, job.c, job.k, job.s, job.use_table, job.narrow, lat, ar_lost);
      if (!job.use_table && lat > 12) begin
        fail($sformatf("first row AR %0d cycles after the start", lat));
      end
      if (job.use_table && early_home.exists(id) && (2 << job.c) <= 512 - job.table_base % 512 &&
          lat > 16) begin
        fail($sformatf("first row AR %0d cycles after the start, table on chip", lat));
      end
    end
    if (job.invalid && row_accepts != 0) fail("an invalid job read rows");
    if (range_group >= 0 && range_seen != 1) begin
      fail($sformatf("RANGE at group %0d pulsed %0d times", range_group, range_seen));
    end
    if (range_group < 0 && range_seen != 0) fail("RANGE without a failing row");
    if (job.error_beat >= 0 && table_error_seen != 1) fail("table error not reported once");
    if (job.error_beat < 0 && table_error_seen != 0) fail("table error without an error beat");
    if (!stopped && rows_left()) fail("row bursts missing at the end of the job");
    if (stopped) drop_table(id);
    // job_stop is held until the next start
    job_active <= 1'b0;
    ended = 1'b1;
    for (int ring = 0; ring < R; ring++) exp_burst[ring].delete();
    repeat ($urandom_range(2, 6)) @(posedge clk);
  endtask

  // test bodies
  job_t jobs[$];
  bit discard_before[$];

  task automatic run_all();
    for (int n = 0; n < jobs.size(); n++) begin
      bit has_next;
      job_t next;
      has_next = (n + 1 < jobs.size());
      next = has_next ? jobs[n+1] : jobs[n];
      run_job(jobs[n], n, has_next, next, n + 1, has_next && discard_before[n+1]);
      if (has_next && discard_before[n+1]) begin
        // the engine waits for every read before it starts again after an abort
        while (!fetch_idle) @(posedge clk);
      end
      if (has_next && next.early && !next.invalid && (hold_early || $urandom_range(0, 1))) begin
        // let the first table burst land before the start
        longint limit;
        limit = cycle + 2000;
        while ((table_left(n + 1) || table_out_job[n+1] != 0) && cycle < limit) @(posedge clk);
        if (cycle >= limit) fail("first table burst of the next job never returned");
        else early_home[n+1] = 1'b1;
      end
    end
  endtask

  function automatic void add(job_t job, bit discard);
    jobs.push_back(job);
    discard_before.push_back(discard);
  endfunction

  initial begin
    int seed;
    job_t job;

    errors = 0;
    ready_pct = 70;
    free_pct = 50;
    lat_min = 4;
    lat_max = 40;
    desc_traffic = 1'b1;
    hold_early = 1'b0;
    burst_count = 0;
    rows_out = 0;
    tab_beat = 0;
    rate_first = -1;
    rate_last = -1;
    desc_acks = 0;
    desc_sent = 0;
    ended = 1'b1;
    stop_cycle = -1;
    first_offer = -1;
    if ($value$plusargs("SEED=%d", seed)) process::self().srandom(seed);

    rst_n = 1'b0;
    job_start = 1'b0;
    job_active = 1'b0;
    job_invalid = 1'b0;
    job_stop = 1'b0;
    job_in_base = '0;
    job_table_base = '0;
    job_in_pitch = '0;
    job_len = '0;
    job_tout = '0;
    job_c = 4'(LOG2R);
    job_s = '0;
    job_k = 3'd1;
    job_narrow = 1'b0;
    job_table = 1'b0;
    job_next_table = 1'b0;
    job_next_table_base = '0;
    job_next_c = '0;
    job_next_discard = 1'b0;
    wait_discard = 1'b0;
    waits_kept = 0;
    late_offers = 0;
    rtn_tag_free = 1'b0;
    rtn_tag_free_id = '0;
    rtn_table_valid = 1'b0;
    rtn_table_data = '0;
    rtn_table_resp = '0;
    rtn_table_last = 1'b0;
    tree_slot_free = '0;
    axi_arready = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    if (axi_arvalid) fail("AR offered without a request");

    case (test_name)
      "basic": begin
        for (int n = 0; n < 6; n++) add(random_job(n, 1'b0, LOG2R + 3), 1'b0);
      end
      "shapes": begin
        // every k and the largest s of each
        for (int k = 1; k <= LOG2R; k++) begin
          job = random_job(k, 1'b0, LOG2R + 2);
          job.k = k;
          job.c = LOG2R + 2;
          job.s = job.c - k;
          job.len = job.tout + ((1 << job.k) - 1) * (1 << job.s);
          job.pitch = ((longint'(job.len) * 2 + 63) / 64) * 64;
          job.narrow = 1'b0;
          add(job, 1'b0);
        end
      end
      "table": begin
        for (int n = 0; n < 5; n++) begin
          job = random_job(n, 1'b1, (n == 2) ? CMAX : LOG2R + 4);
          job.early = (n != 0) && $urandom_range(0, 3) != 0;
          add(job, 1'b0);
        end
      end
      "range": begin
        for (int n = 0; n < 3; n++) begin
          int groups;
          int bad_group;
          int bad_row;
          job = random_job(n, 1'b1, LOG2R + 3);
          job.early = n != 0;
          groups = 1 << (job.c - LOG2R);
          bad_group = $urandom_range(0, groups - 1);
          bad_row = bad_group * R + $urandom_range(0, R - 1);
          set_entry(job, bad_row, job.len - job.tout - (1 << job.k) + 2 + $urandom_range(0, 3));
          add(job, 1'b0);
        end
        add(random_job(3, 1'b1, LOG2R + 2), 1'b0);
      end
      "table_error": begin
        hold_early = 1'b1;
        job = random_job(0, 1'b1, LOG2R + 6);
        job.error_beat = (job.c + 1 > BS) ? $urandom_range(0, (1 << (job.c + 1 - BS)) - 1) : 0;
        add(job, 1'b0);
        job = random_job(1, 1'b1, LOG2R + 3);
        job.early = 1'b1;
        job.error_beat = 0;
        add(job, 1'b0);
        job = random_job(2, 1'b1, LOG2R + 3);
        job.early = 1'b1;
        add(job, 1'b0);
      end
      "pitch": begin
        // pitches over the whole field, with the last row still below the top of memory
        for (int n = 0; n < 5; n++) begin
          longint span;
          longint unsigned pick;
          longint unsigned places;
          job = random_job(n, n % 2 == 1, (n == 4) ? CMAX : LOG2R + 4);
          job.pitch = 64 * longint'($urandom_range(0, 32'h03ff_ffff));
          if (n == 4) job.pitch = job.pitch % (64'd1 << 28);
          if (job.pitch < 64 * ((longint'(job.len) * 2 + 63) / 64)) begin
            job.pitch = 64 * ((longint'(job.len) * 2 + 63) / 64);
          end
          span = (64'd1 << job.c) * job.pitch;
          pick = {$urandom(), $urandom()};
          places = ((64'd1 << AW) - span) / 64;
          job.in_base = 64 * longint'(pick % places);
          add(job, 1'b0);
        end
      end
      "table_long": begin
        // a slow reader keeps the walker well behind the table reads
        free_pct = 5;
        job = random_job(0, 1'b1, CMAX);
        job.c = CMAX;
        job.k = LOG2R;
        job.tout = S;
        job.len = job.tout + R - 1 + $urandom_range(0, 40);
        job.pitch = ((longint'(job.len) * 2 + 63) / 64) * 64;
        job.narrow = 1'b0;
        for (int row = 0; row < (1 << job.c); row++) begin
          set_entry(job, row, $urandom_range(0, job.len - job.tout - R + 1));
        end
        add(job, 1'b0);
      end
      "stop": begin
        for (int n = 0; n < 4; n++) begin
          job = random_job(n, n % 2 == 1, LOG2R + 3);
          job.stop_after = (n == 3) ? -1 : $urandom_range(0, 40);
          add(job, 1'b0);
        end
      end
      "discard": begin
        add(random_job(0, 1'b0, LOG2R + 2), 1'b0);
        for (int n = 1; n < 13; n++) begin
          job = random_job(n, 1'b1, LOG2R + 3);
          job.early = n % 2;
          add(job, 1'b1);
        end
      end
      "invalid": begin
        job = random_job(0, 1'b0, LOG2R + 2);
        job.invalid = 1'b1;
        add(job, 1'b0);
        add(random_job(1, 1'b0, LOG2R + 2), 1'b0);
      end
      "rate": begin
        ready_pct = 100;
        free_pct = 100;
        lat_min = 10;
        lat_max = 10;
        desc_traffic = 1'b0;
        job = random_job(0, 1'b0, LOG2R + 2);
        job.c = LOG2R + 2;
        job.k = LOG2R;
        job.s = 0;
        job.narrow = 1'b0;
        job.tout = 1024;
        job.len = job.tout + R - 1;
        job.pitch = ((longint'(job.len) * 2 + 63) / 64) * 64;
        add(job, 1'b0);
      end
      "random": begin
        for (int n = 0; n < 10; n++) begin
          bit with_table;
          with_table = $urandom_range(0, 1);
          job = random_job(n, with_table, LOG2R + 4);
          job.early = with_table && n != 0 && $urandom_range(0, 1);
          if ($urandom_range(0, 5) == 0) job.stop_after = $urandom_range(0, 60);
          // the engine previews only valid descriptors
          if ($urandom_range(0, 7) == 0) begin
            job.invalid = 1'b1;
            job.early = 1'b0;
          end
          add(job, n != 0 && $urandom_range(0, 4) == 0);
        end
      end
      "desc_wait": begin
        // a descriptor AR waiting at the port keeps the fetch busy after its request is withdrawn
        desc_traffic = 1'b0;
        for (int n = 0; n < 6; n++) begin
          longint limit;
          int waits;
          ready_pct = 0;
          repeat ($urandom_range(2, 10)) @(posedge clk);
          job_desc_req <= 1'b1;
          job_desc_addr_req <= AW'(64'h00_8000_0000 + 64 * $urandom_range(0, 1023));
          limit = cycle + 100;
          do @(posedge clk); while (!(axi_arvalid && axi_arid == RSY_DD_DESC_ID) && cycle < limit);
          if (cycle >= limit) fail("descriptor AR never offered");
          job_desc_req <= 1'b0;
          waits = $urandom_range(3, 30);
          repeat (waits) begin
            @(posedge clk);
            if (!(axi_arvalid && axi_arid == RSY_DD_DESC_ID)) fail("descriptor AR dropped before its acceptance");
            if (fetch_idle) fail("fetch_idle with a descriptor AR offered");
          end
          ready_pct = 100;
          limit = cycle + 10;
          do @(posedge clk); while (!fetch_desc_ack && cycle < limit);
          if (cycle >= limit) fail("descriptor AR not accepted");
          desc_acks++;
          desc_sent++;
          @(posedge clk);
          if (!fetch_idle) fail("not idle after the descriptor AR was accepted");
        end
        ready_pct = 70;
      end
      "held_busy": begin
        // a held table descriptor with no job running: not idle from its first cycle until
        // its first table burst is back
        desc_traffic = 1'b0;
        for (int n = 0; n < 6; n++) begin
          longint limit;
          job = random_job(n, 1'b1, LOG2R + 3);
          ready_pct = (n % 2 == 0) ? 100 : 30;
          repeat ($urandom_range(1, 10)) @(posedge clk);
          if (!fetch_idle) fail("not idle before the table descriptor is held");
          preview(job, n);
          @(posedge clk);
          limit = cycle + 2000;
          while ((table_left(n) || table_out_job[n] != 0) && cycle < limit) begin
            if (fetch_idle) fail($sformatf("fetch_idle with table descriptor %0d held and its first burst not back", n));
            @(posedge clk);
          end
          if (cycle >= limit) fail("first table burst of the held descriptor never returned");
          discard_cycle[n] = cycle + 2;
          wait_discard <= 1'b1;
          @(posedge clk);
          wait_discard <= 1'b0;
          job_next_discard <= 1'b1;
          job_next_table <= 1'b0;
          @(posedge clk);
          job_next_discard <= 1'b0;
          repeat (3) @(posedge clk);
          if (!fetch_idle) fail("not idle after the held descriptor was discarded");
        end
        ready_pct = 70;
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    run_all();
    repeat (50) @(posedge clk);
    if (!fetch_idle) fail("not idle at the end");
    foreach (discard_cycle[id]) drop_table(id);
    if (exp_table.size() != 0) fail($sformatf("%0d table bursts never read", exp_table.size()));
    if (desc_traffic && desc_sent == 0) fail("no descriptor read was made");
    if (test_name == "rate") begin
      real interval;
      interval = real'(rate_last - rate_first) / real'(burst_count - 1);
      $display("rate: %0d row bursts, one every %0.2f cycles", burst_count, interval);
      if (interval > real'(BURST)) begin
        fail($sformatf("row bursts every %0.2f cycles", interval));
      end
    end
    $display("%0d descriptor reads, %0d row bursts", desc_acks, burst_count);
    $display("%0d held table waits kept, %0d discarded table bursts offered in the wait cycle",
             waits_kept, late_offers);
    if (errors == 0) $display("TEST %s PASS", test_name);
    else $display("TEST %s FAIL (%0d errors)", test_name, errors);
    $finish;
  end

  initial begin
    #(2 * 2000000);
    fail("watchdog");
    $finish;
  end

endmodule

module rsy_pref_tb;
  `include "rsy_params.vh"

  localparam int H = RSY_H;
  localparam int JS = RSY_JOB_SLOTS;
  localparam int DW = RSY_AXI_DW;
  localparam int BEAT_BYTES = DW / 8;
  localparam int BB = RSY_BURST_BEATS;
  localparam int WORDS_PER_BEAT = RSY_BEAT_BINS / RSY_WORD_BINS;
  localparam int MAX_JOBS = 16;
  localparam int MAX_BURSTS = 256;
  localparam logic [39:0] SPECTRUM_BASE = 40'h12_3400_0000;
  localparam logic [39:0] DESC_BASE = 40'h0a_0000_0000;

  typedef struct {
    int nbins;
    logic [39:0] addr;
    int kill_at;
    int error_burst;
  } job_t;

  typedef struct {
    logic [6:0] id;
    logic [39:0] addr;
    int len;
    int beat;
    longint due;
    bit error_beat;
  } burst_t;

  logic clk = 1'b0;
  longint cycle;
  bit desc_now;
  bit desc_first;
  int resets;
  int lane_job;
  logic rst_n;

  // scheduler side
  logic sched_disp_valid;
  logic sched_disp_slot;
  logic [JS-1:0] sched_slot_valid;
  logic [JS*RSY_NBINS_W-1:0] sched_slot_nbins;
  logic [JS*RSY_AXI_AW-1:0] sched_slot_addr;
  logic [JS-1:0] sched_slot_kill;
  logic sched_ar_valid;
  logic [RSY_AXI_IDW-1:0] sched_ar_id;
  logic [RSY_AXI_AW-1:0] sched_ar_addr;
  logic [7:0] sched_ar_len;
  logic pref_sched_ar_ready;
  logic [JS-1:0] pref_job_idle;
  logic pref_count_burst;

  // AXI read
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
  logic [DW-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;

  // between the units
  logic pref_tag_valid;
  logic [RSY_TAG_W-1:0] pref_tag_id;
  logic [RSY_LANE_W-1:0] pref_tag_ring;
  logic [RSY_SLOT_W-1:0] pref_tag_slot;
  logic pref_tag_job;
  logic rtn_tag_free_valid;
  logic [RSY_TAG_W-1:0] rtn_tag_free_id;
  logic rtn_land_valid;
  logic [RSY_LANE_W-1:0] rtn_land_ring;
  logic [RSY_SLOT_W-1:0] rtn_land_slot;
  logic rtn_land_job;
  logic rtn_wr_valid;
  logic [RSY_PAIR_W-1:0] rtn_wr_pair;
  logic [1:0] rtn_wr_bank;
  logic [RSY_RAM_AW-1:0] rtn_wr_addr;
  logic [2*RSY_RAM_DW-1:0] rtn_wr_data;
  logic rtn_desc_valid;
  logic [RSY_QW-1:0] rtn_desc_queue;
  logic [DW-1:0] rtn_desc_data;
  logic rtn_desc_last;
  logic rtn_desc_error;
  logic [JS-1:0] rtn_fail_set;
  logic rtn_count_beat;

  // lanes
  logic [H-1:0] lkp_rd_valid;
  logic [H*RSY_RING_WORD_W-1:0] lkp_rd_word;
  logic [H-1:0] pref_rd_grant;
  logic [H-1:0] pref_rd_dvalid;
  logic [H*RSY_RAM_DW-1:0] pref_rd_data;
  logic [H*RSY_RING_SLOTS-1:0] pref_ring_alloc;
  logic [H*RSY_RING_SLOTS-1:0] pref_ring_landed;
  logic [H*RSY_RING_SLOTS-1:0] pref_ring_first;
  logic [H*RSY_SLOT_W-1:0] pref_ring_rdptr;
  logic [H-1:0] lkp_ring_release;

  always #1 clk = !clk;

  rsy_pref u_pref (
    .clk                (clk),
    .rst_n              (rst_n),
    .sched_disp_valid   (sched_disp_valid),
    .sched_disp_slot    (sched_disp_slot),
    .sched_slot_valid   (sched_slot_valid),
    .sched_slot_nbins   (sched_slot_nbins),
    .sched_slot_addr    (sched_slot_addr),
    .sched_slot_kill    (sched_slot_kill),
    .sched_ar_valid     (sched_ar_valid),
    .sched_ar_id        (sched_ar_id),
    .sched_ar_addr      (sched_ar_addr),
    .sched_ar_len       (sched_ar_len),
    .pref_sched_ar_ready(pref_sched_ar_ready),
    .axi_arvalid        (axi_arvalid),
    .axi_arready        (axi_arready),
    .axi_arid           (axi_arid),
    .axi_araddr         (axi_araddr),
    .axi_arlen          (axi_arlen),
    .axi_arsize         (axi_arsize),
    .axi_arburst        (axi_arburst),
    .pref_tag_valid     (pref_tag_valid),
    .pref_tag_id        (pref_tag_id),
    .pref_tag_ring      (pref_tag_ring),
    .pref_tag_slot      (pref_tag_slot),
    .pref_tag_job       (pref_tag_job),
    .rtn_tag_free_valid (rtn_tag_free_valid),
    .rtn_tag_free_id    (rtn_tag_free_id),
    .rtn_land_valid     (rtn_land_valid),
    .rtn_land_ring      (rtn_land_ring),
    .rtn_land_slot      (rtn_land_slot),
    .rtn_land_job       (rtn_land_job),
    .rtn_wr_valid       (rtn_wr_valid),
    .rtn_wr_pair        (rtn_wr_pair),
    .rtn_wr_bank        (rtn_wr_bank),
    .rtn_wr_addr        (rtn_wr_addr),
    .rtn_wr_data        (rtn_wr_data),
    .lkp_rd_valid       (lkp_rd_valid),
    .lkp_rd_word        (lkp_rd_word),
    .pref_rd_grant      (pref_rd_grant),
    .pref_rd_dvalid     (pref_rd_dvalid),
    .pref_rd_data       (pref_rd_data),
    .pref_ring_alloc    (pref_ring_alloc),
    .pref_ring_landed   (pref_ring_landed),
    .pref_ring_first    (pref_ring_first),
    .pref_ring_rdptr    (pref_ring_rdptr),
    .lkp_ring_release   (lkp_ring_release),
    .pref_job_idle      (pref_job_idle),
    .pref_count_burst   (pref_count_burst)
  );

  rsy_rtn u_rtn (
    .clk               (clk),
    .rst_n             (rst_n),
    .axi_rvalid        (axi_rvalid),
    .axi_rready        (axi_rready),
    .axi_rid           (axi_rid),
    .axi_rdata         (axi_rdata),
    .axi_rresp         (axi_rresp),
    .axi_rlast         (axi_rlast),
    .pref_tag_valid    (pref_tag_valid),
    .pref_tag_id       (pref_tag_id),
    .pref_tag_ring     (pref_tag_ring),
    .pref_tag_slot     (pref_tag_slot),
    .pref_tag_job      (pref_tag_job),
    .rtn_tag_free_valid(rtn_tag_free_valid),
    .rtn_tag_free_id   (rtn_tag_free_id),
    .rtn_land_valid    (rtn_land_valid),
    .rtn_land_ring     (rtn_land_ring),
    .rtn_land_slot     (rtn_land_slot),
    .rtn_land_job      (rtn_land_job),
    .rtn_wr_valid      (rtn_wr_valid),
    .rtn_wr_pair       (rtn_wr_pair),
    .rtn_wr_bank       (rtn_wr_bank),
    .rtn_wr_addr       (rtn_wr_addr),
    .rtn_wr_data       (rtn_wr_data),
    .rtn_desc_valid    (rtn_desc_valid),
    .rtn_desc_queue    (rtn_desc_queue),
    .rtn_desc_data     (rtn_desc_data),
    .rtn_desc_last     (rtn_desc_last),
    .rtn_desc_error    (rtn_desc_error),
    .sched_slot_kill   (sched_slot_kill),
    .rtn_fail_set      (rtn_fail_set),
    .rtn_count_beat    (rtn_count_beat)
  );

  // memory contents are a hash of the byte address
  function automatic logic [15:0] mem16(logic [39:0] addr);
    logic [31:0] mixed;
    mixed = (addr[31:0] ^ {24'd0, addr[39:32]}) * 32'h9e37_79b1;
    return mixed[31:16] ^ mixed[15:0];
  endfunction

  function automatic logic [DW-1:0] mem_beat(logic [39:0] addr);
    logic [DW-1:0] data;
    for (int half = 0; half < DW / 16; half++) begin
      data[half*16+:16] = mem16(addr + 40'(2 * half));
    end
    return data;
  endfunction

  // bins of generator h: 0 .. min(floor((nbins-1)*h/H)+1, nbins-1)
  function automatic int last_bin(int nbins, int lane);
    longint product;
    int quotient;
    product = longint'(nbins - 1) * (lane + 1);
    quotient = int'(product >> RSY_LOG2H);
    return (quotient + 1 > nbins - 1) ? nbins - 1 : quotient + 1;
  endfunction

  function automatic int last_burst(int nbins, int lane);
    return last_bin(nbins, lane) >> 7;
  endfunction

  function automatic int burst_len(int nbins, int lane, int burst);
    if (burst < last_burst(nbins, lane)) return BB - 1;
    return (last_bin(nbins, lane) & 127) >> RSY_LOG2_BEAT_BINS;
  endfunction

  // test setup
  string test_name;
  job_t jobs[MAX_JOBS];
  int job_count;
  int desc_reads;
  longint max_cycles;
  int errors;

  int trace_ring = -1;

  always @(posedge clk) begin
    if (rst_n && trace_ring >= 0) begin
      if (pref_tag_valid && pref_tag_ring == trace_ring)
        $display("%0d trace: AR tag %0d slot %0d job %0d addr %h len %0d", cycle, pref_tag_id,
                 pref_tag_slot, pref_tag_job, axi_araddr, axi_arlen);
      if (rtn_land_valid && rtn_land_ring == trace_ring)
        $display("%0d trace: land slot %0d job %0d", cycle, rtn_land_slot, rtn_land_job);
      if (lkp_ring_release[trace_ring])
        $display("%0d trace: release rdptr %0d", cycle, pref_ring_rdptr[trace_ring*RSY_SLOT_W+:RSY_SLOT_W]);
      if (pref_rd_grant[trace_ring])
        $display("%0d trace: read word %0d", cycle, lkp_rd_word[trace_ring*RSY_RING_WORD_W+:RSY_RING_WORD_W]);
      if (rtn_wr_valid && ((rtn_wr_addr[5] ? H - 1 - int'(rtn_wr_pair) : int'(rtn_wr_pair)) == trace_ring))
        $display("%0d trace: write slot %0d row %0d bank %b", cycle, rtn_wr_addr[4:2], rtn_wr_addr[1:0],
                 rtn_wr_bank);
    end
  end

  task automatic fail(string text);
    errors++;
    $error("%0t %s", $time, text);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name) && !$value$plusargs("test=%s", test_name))
      test_name = "basic";
    void'($value$plusargs("trace_ring=%d", trace_ring));
    desc_reads = 0;
    max_cycles = 200000;
    job_count = 0;
    case (test_name)
      "basic": begin
        jobs[0] = '{4096, SPECTRUM_BASE, -1, -1};
        jobs[1] = '{2048, SPECTRUM_BASE + 40'h100_0000, -1, -1};
        job_count = 2;
        desc_reads = 6;
      end
      "short": begin
        jobs[0] = '{RSY_BEAT_BINS, SPECTRUM_BASE, -1, -1};
        jobs[1] = '{0, SPECTRUM_BASE + 40'h100_0000, -1, -1};
        jobs[2] = '{3 * RSY_BEAT_BINS, SPECTRUM_BASE + 40'h200_0000, -1, -1};
        jobs[3] = '{128, SPECTRUM_BASE + 40'h300_0000, -1, -1};
        jobs[4] = '{RSY_BEAT_BINS * 9, SPECTRUM_BASE + 40'h400_0000, -1, -1};
        jobs[5] = '{0, SPECTRUM_BASE + 40'h500_0000, -1, -1};
        jobs[6] = '{1024 + RSY_BEAT_BINS, SPECTRUM_BASE + 40'h600_0000, -1, -1};
        job_count = 7;
        desc_reads = 4;
      end
      "kill": begin
        jobs[0] = '{65536, SPECTRUM_BASE, 700, -1};
        jobs[1] = '{4096, SPECTRUM_BASE + 40'h100_0000, 0, -1};
        jobs[2] = '{0, SPECTRUM_BASE + 40'h200_0000, 0, -1};
        jobs[3] = '{2048, SPECTRUM_BASE + 40'h300_0000, -1, -1};
        job_count = 4;
        desc_reads = 2;
      end
      "error": begin
        jobs[0] = '{8192, SPECTRUM_BASE, -1, 40};
        jobs[1] = '{4096, SPECTRUM_BASE + 40'h100_0000, -1, -1};
        job_count = 2;
        desc_reads = 3;
      end
      "reset": begin
        jobs[0] = '{8192, SPECTRUM_BASE, -1, -1};
        jobs[1] = '{2048, SPECTRUM_BASE + 40'h100_0000, -1, -1};
        job_count = 2;
        desc_reads = 3;
      end
      "rate": begin
        jobs[0] = '{1 << 17, SPECTRUM_BASE, -1, -1};
        jobs[1] = '{1 << 15, SPECTRUM_BASE + 40'h100_0000, -1, -1};
        job_count = 2;
        max_cycles = 400000;
      end
      "rate_full": begin
        jobs[0] = '{1 << 20, SPECTRUM_BASE, -1, -1};
        jobs[1] = '{1 << 16, SPECTRUM_BASE + 40'h400_0000, -1, -1};
        job_count = 2;
        max_cycles = 1400000;
      end
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
  end

  // cycle counter and reset
  initial begin
    cycle = 0;
    desc_now = 1'b0;
    desc_first = 1'b0;
    resets = 0;
    clear_jobs();
    clear_desc();
    clear_slave();
    clear_lanes();

    // a real falling edge, so that a random start state is reset as well
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // reset again with traffic in flight, memory side included, and run the list anew
    if (test_name == "reset") begin
      wait (cycle == 1500);
      #0.5 rst_n = 1'b0;
      repeat (2) @(posedge clk);
      clear_jobs();
      clear_desc();
      clear_slave();
      clear_lanes();
      repeat (4) @(posedge clk);
      #0.5 rst_n = 1'b1;
      desc_now = 1'b1;
      resets++;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      fail("cycle watchdog expired");
      $finish;
    end
  end

  // jobs
  int disp_next;
  int disp_cycle[MAX_JOBS];
  longint done_cycle[MAX_JOBS];
  int slot_job[JS];
  bit slot_busy[JS];
  bit job_ended[MAX_JOBS];
  bit job_killed[MAX_JOBS];
  bit job_freed[MAX_JOBS];
  int job_bursts[MAX_JOBS];
  bit started;

  task automatic clear_jobs();
    sched_disp_valid = 1'b0;
    sched_disp_slot = 1'b0;
    sched_slot_valid = '0;
    sched_slot_nbins = '0;
    sched_slot_addr = '0;
    sched_slot_kill = '0;
    disp_next = 0;
    started = 1'b0;
    for (int slot = 0; slot < JS; slot++) begin
      slot_busy[slot] = 1'b0;
      slot_job[slot] = -1;
    end
    for (int job = 0; job < MAX_JOBS; job++) begin
      job_bursts[job] = 0;
      job_ended[job] = 1'b0;
      job_killed[job] = 1'b0;
      disp_cycle[job] = 0;
      done_cycle[job] = 0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      sched_disp_valid <= 1'b0;

      // free a slot once the lanes have ended its job and the prefetcher is idle
      for (int slot = 0; slot < JS; slot++) begin
        if (slot_busy[slot] && job_ended[slot_job[slot]] && pref_job_idle[slot] &&
            cycle > disp_cycle[slot_job[slot]] + 8) begin
          if (job_bursts[slot_job[slot]] != 0)
            fail($sformatf("job %0d idle with %0d bursts in flight", slot_job[slot],
                           job_bursts[slot_job[slot]]));
          slot_busy[slot] = 1'b0;
          job_freed[slot_job[slot]] = 1'b1;
          sched_slot_valid[slot] <= 1'b0;
          sched_slot_kill[slot] <= 1'b0;
        end
      end

      // scripted kills, and a kill one cycle after a failed beat
      for (int slot = 0; slot < JS; slot++) begin
        if (slot_busy[slot]) begin
          automatic int job = slot_job[slot];
          if (rtn_fail_set[slot] ||
              (jobs[job].kill_at > 0 && cycle == disp_cycle[job] + jobs[job].kill_at)) begin
            sched_slot_kill[slot] <= 1'b1;
            job_killed[job] = 1'b1;
          end
        end
      end

      // dispatch in order into alternating slots
      if (cycle > 20 && disp_next < job_count && !slot_busy[disp_next % JS]) begin
        automatic int slot = disp_next % JS;
        sched_disp_valid <= 1'b1;
        sched_disp_slot <= slot[0];
        sched_slot_valid[slot] <= 1'b1;
        sched_slot_nbins[slot*RSY_NBINS_W+:RSY_NBINS_W] <= RSY_NBINS_W'(jobs[disp_next].nbins);
        sched_slot_addr[slot*RSY_AXI_AW+:RSY_AXI_AW] <= jobs[disp_next].addr;
        sched_slot_kill[slot] <= (jobs[disp_next].kill_at == 0);
        job_killed[disp_next] = (jobs[disp_next].kill_at == 0);
        slot_busy[slot] = 1'b1;
        slot_job[slot] = disp_next;
        disp_cycle[disp_next] = int'(cycle);
        started = 1'b1;
        disp_next++;
      end
    end
  end

  // descriptor reads
  int desc_sent;
  int desc_pending[RSY_QUEUES];
  int desc_beats[RSY_QUEUES];
  logic [39:0] desc_addr[RSY_QUEUES];
  int desc_done;
  int desc_errors;
  int desc_error_queue;
  int desc_error_seen;

  task automatic clear_desc();
    sched_ar_valid = 1'b0;
    sched_ar_id = '0;
    sched_ar_addr = '0;
    sched_ar_len = '0;
    desc_sent = 0;
    desc_done = 0;
    desc_errors = 0;
    desc_error_queue = -1;
    desc_error_seen = 0;
    for (int queue = 0; queue < RSY_QUEUES; queue++) begin
      desc_pending[queue] = 0;
      desc_beats[queue] = 0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (desc_first) begin
        if (!pref_sched_ar_ready) fail("descriptor read refused in the first cycle after reset");
        desc_first = 1'b0;
      end
      if (sched_ar_valid && pref_sched_ar_ready) begin
        sched_ar_valid <= 1'b0;
      end else if (!sched_ar_valid && desc_sent < desc_reads &&
                   (desc_now || (cycle > 30 && $urandom_range(99) < 2))) begin
        automatic int queue = $urandom_range(RSY_QUEUES - 1);
        if (desc_pending[queue] == 0) begin
          desc_pending[queue] = 1;
          desc_beats[queue] = 0;
          desc_addr[queue] = DESC_BASE + 40'(queue * 40'h1_0000) + 40'(desc_sent * 64);
          desc_first = desc_now;
          desc_now = 1'b0;
          sched_ar_valid <= 1'b1;
          sched_ar_id <= RSY_DESC_ID_BASE + 7'(queue);
          sched_ar_addr <= desc_addr[queue];
          sched_ar_len <= 8'(RSY_DESC_BEATS - 1);
          desc_sent++;
          started = 1'b1;
        end
      end

      if (rtn_desc_valid) begin
        automatic int queue = int'(rtn_desc_queue);
        automatic logic [39:0] beat_addr = desc_addr[queue] + 40'(desc_beats[queue] * BEAT_BYTES);
        if (desc_pending[queue] == 0) fail($sformatf("descriptor beat for idle queue %0d", queue));
        if (rtn_desc_data !== mem_beat(beat_addr))
          fail($sformatf("descriptor data mismatch queue %0d beat %0d", queue, desc_beats[queue]));
        if (queue == desc_error_queue && desc_beats[queue] == 0) begin
          if (rtn_desc_error !== 1'b1) fail("descriptor error response not flagged");
          desc_error_seen++;
          desc_error_queue = -1;
        end else if (rtn_desc_error !== 1'b0) begin
          fail("descriptor error flag without an error response");
        end
        if (rtn_desc_last !== (desc_beats[queue] == RSY_DESC_BEATS - 1))
          fail($sformatf("descriptor last flag wrong on beat %0d", desc_beats[queue]));
        desc_beats[queue]++;
        if (rtn_desc_last) begin
          desc_pending[queue] = 0;
          desc_done++;
        end
      end
    end
  end

  // AXI read slave
  burst_t bursts[$];
  int spectrum_bursts;
  int spectrum_bytes;
  int beats_sent;
  int count_bursts;
  int count_beats;
  int ring_next_burst[H][MAX_JOBS];
  int outstanding;
  int max_outstanding;
  int error_armed;
  longint rate_bytes;
  longint tag_sum;
  longint tag_full;
  longint tag_cycles;
  longint rate_first;
  longint rate_last;

  task automatic clear_slave();
    bursts.delete();
    axi_arready = 1'b0;
    axi_rvalid = 1'b0;
    axi_rid = '0;
    axi_rdata = '0;
    axi_rresp = '0;
    axi_rlast = 1'b0;
    spectrum_bursts = 0;
    spectrum_bytes = 0;
    beats_sent = 0;
    count_bursts = 0;
    count_beats = 0;
    outstanding = 0;
    max_outstanding = 0;
    error_armed = 0;
    rate_bytes = 0;
    tag_sum = 0;
    tag_full = 0;
    tag_cycles = 0;
    rate_first = 0;
    rate_last = 0;
    for (int ring = 0; ring < H; ring++) begin
      for (int job = 0; job < MAX_JOBS; job++) ring_next_burst[ring][job] = 0;
    end
  endtask

  // job of a slot as seen by the prefetcher at the handshake
  function automatic int job_of_slot(logic slot);
    return slot_job[slot];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      axi_arready <= 1'b0;
      axi_rvalid <= 1'b0;
      if (axi_arvalid !== 1'b0) fail("arvalid during reset");
    end else begin
      if (!started && axi_arvalid) fail("read issued before any job or descriptor read");
      if (pref_count_burst) count_bursts++;
      if (rtn_land_valid && slot_job[rtn_land_job] >= 0) job_bursts[slot_job[rtn_land_job]]--;
      if (rtn_count_beat) count_beats++;

      // read address
      if (axi_arvalid && axi_arready) begin
        automatic burst_t burst;
        burst.id = axi_arid;
        burst.addr = axi_araddr;
        burst.len = int'(axi_arlen);
        burst.beat = 0;
        burst.due = cycle + longint'($urandom_range(450, 200));
        burst.error_beat = 1'b0;
        if (axi_arsize !== RSY_AXI_SIZE) fail("arsize is not the full width");
        if (axi_arburst !== RSY_BURST_INCR) fail("arburst is not INCR");
        foreach (bursts[index]) begin
          if (bursts[index].id == axi_arid) fail($sformatf("arid %0d reused while open", axi_arid));
        end
        if (axi_arid[6]) begin
          automatic int queue = int'(axi_arid[5:0]);
          if (test_name == "error" && desc_errors == 0) begin
            burst.error_beat = 1'b1;
            desc_errors++;
            desc_error_queue = queue;
          end
          if (queue >= RSY_QUEUES || desc_pending[queue] == 0) fail("unexpected descriptor read");
          else if (axi_araddr !== desc_addr[queue] || axi_arlen !== 8'(RSY_DESC_BEATS - 1))
            fail("descriptor read shape");
        end else begin
          automatic int ring = int'(pref_tag_ring);
          automatic int job = job_of_slot(pref_tag_job);
          automatic int index;
          automatic int bytes = (burst.len + 1) * BEAT_BYTES;
          if (!pref_tag_valid || pref_tag_id !== axi_arid[5:0]) fail("no tag with a spectrum read");
          if (job < 0) begin
            fail("spectrum read for an empty job slot");
          end else begin
            index = ring_next_burst[ring][job];
            if (job_killed[job] && jobs[job].kill_at == 0) fail("read for a job killed at dispatch");
            if (axi_araddr !== jobs[job].addr + 40'(256 * index))
              fail($sformatf("ring %0d job %0d burst %0d address %h", ring, job, index, axi_araddr));
            if (index > last_burst(jobs[job].nbins, ring))
              fail($sformatf("ring %0d job %0d reads past its last burst", ring, job));
            else if (burst.len != burst_len(jobs[job].nbins, ring, index))
              fail($sformatf("ring %0d job %0d burst %0d len %0d expected %0d", ring, job, index,
                             burst.len, burst_len(jobs[job].nbins, ring, index)));
            if (axi_araddr + 40'(bytes) > jobs[job].addr + 40'(2 * jobs[job].nbins))
              fail("read past the end of the spectrum");
            if (axi_araddr[11:0] + 13'(bytes) > 13'h1000) fail("burst crosses 4 KB");
            ring_next_burst[ring][job] = index + 1;
            job_bursts[job]++;
            if (jobs[job].error_burst == spectrum_bursts) begin
              burst.error_beat = 1'b1;
              error_armed = 1;
            end
          end
          spectrum_bursts++;
          spectrum_bytes += bytes;
          outstanding++;
          if (outstanding > max_outstanding) max_outstanding = outstanding;
        end
        bursts.push_back(burst);
      end
      axi_arready <= ($urandom_range(99) < 85);
      if (lane_job >= 0 && !job_ended[lane_job]) begin
        tag_cycles++;
        tag_sum += outstanding;
        if (outstanding == RSY_TAGS) tag_full++;
      end

      // one beat a cycle from a random ready burst, with a quarter of cycles stalled
      if (axi_rvalid) begin
        if (!axi_rready) fail("rready low outside reset");
        beats_sent++;
      end
      axi_rvalid <= 1'b0;
      axi_rlast <= 1'b0;
      if ($urandom_range(99) >= 25) begin
        automatic int ready[$];
        foreach (bursts[index]) begin
          if (bursts[index].due <= cycle) ready.push_back(index);
        end
        if (ready.size() > 0) begin
          automatic int pick = ready[$urandom_range(ready.size() - 1)];
          automatic logic [39:0] beat_addr = bursts[pick].addr + 40'(bursts[pick].beat * BEAT_BYTES);
          automatic bit last = (bursts[pick].beat == bursts[pick].len);
          axi_rvalid <= 1'b1;
          axi_rid <= bursts[pick].id;
          axi_rdata <= mem_beat(beat_addr);
          axi_rresp <= (bursts[pick].error_beat &&
                        bursts[pick].beat == (bursts[pick].id[6] ? 0 : (bursts[pick].len > 0 ? 1 : 0))) ?
              RSY_RESP_SLVERR : RSY_RESP_OKAY;
          axi_rlast <= last;
          if (!bursts[pick].id[6]) begin
            rate_bytes += BEAT_BYTES;
            if (rate_first == 0) rate_first = cycle;
            rate_last = cycle;
          end
          if (last) begin
            if (!bursts[pick].id[6]) outstanding--;
            bursts.delete(pick);
          end else begin
            bursts[pick].beat++;
          end
        end
      end
    end
  end

  // lanes
  typedef struct {
    int pos;
    int job;
    int index;
    bit checked;
  } record_t;

  record_t ring_queue[H][$];
  int ident_pos[H];
  int ring_jobs[H];
  int ring_slots_seen[H][MAX_JOBS];
  int read_record[H];
  int read_word[H];
  int read_done[H];
  int read_retries;
  int stall_ring[H];
  bit read_issued[H];
  bit read_wait[H];
  longint release_cycle[H];
  bit lane_drain[H];
  int lane_cursor;
  longint bin_k;
  int words_checked;

  function automatic int nth_lane_job(int nth);
    int count = 0;
    for (int job = 0; job < job_count; job++) begin
      if (jobs[job].nbins != 0) begin
        if (count == nth) return job;
        count++;
      end
    end
    return -1;
  endfunction

  function automatic bit slot_bit(logic [H*RSY_RING_SLOTS-1:0] bits, int ring, int pos);
    return bits[ring*RSY_RING_SLOTS+pos];
  endfunction

  function automatic int find_record(int ring, int job, int index);
    for (int entry = 0; entry < ring_queue[ring].size(); entry++) begin
      if (ring_queue[ring][entry].job == job && ring_queue[ring][entry].index == index) return entry;
    end
    return -1;
  endfunction

  function automatic bit has_job(int ring, int job);
    for (int entry = 0; entry < ring_queue[ring].size(); entry++) if (ring_queue[ring][entry].job == job) return 1'b1;
    return 1'b0;
  endfunction

  task automatic clear_lanes();
    for (int ring = 0; ring < H; ring++) ring_queue[ring].delete();
    lkp_rd_valid = '0;
    lkp_rd_word = '0;
    lkp_ring_release = '0;
    lane_cursor = 0;
    lane_job = -1;
    bin_k = 0;
    words_checked = 0;
    read_retries = 0;
    for (int job = 0; job < MAX_JOBS; job++) job_freed[job] = 1'b0;
    for (int ring = 0; ring < H; ring++) begin
      ident_pos[ring] = 0;
      ring_jobs[ring] = 0;
      read_issued[ring] = 1'b0;
      read_wait[ring] = 1'b0;
      read_record[ring] = -1;
      read_word[ring] = 0;
      read_done[ring] = 0;
      stall_ring[ring] = 0;
      release_cycle[ring] = -10;
      lane_drain[ring] = 1'b0;
      for (int job = 0; job < MAX_JOBS; job++) ring_slots_seen[ring][job] = 0;
    end
  endtask

  // identify new slots and check landed ones through the lane read port
  always @(posedge clk) begin
    if (rst_n) begin
      for (int ring = 0; ring < H; ring++) begin
        automatic int pos = ident_pos[ring];

        // a slot released last cycle still shows as allocated
        if (ring_queue[ring].size() < RSY_RING_SLOTS && slot_bit(pref_ring_alloc, ring, pos) &&
            !(release_cycle[ring] >= cycle - 1 && ring_queue[ring].size() == RSY_RING_SLOTS - 1)) begin
          automatic record_t record;
          automatic int job;
          if (slot_bit(pref_ring_first, ring, pos)) begin
            job = nth_lane_job(ring_jobs[ring]);
            ring_jobs[ring]++;
            if (job < 0) fail($sformatf("ring %0d: first slot with no job", ring));
          end else begin
            job = (ring_jobs[ring] > 0) ? nth_lane_job(ring_jobs[ring] - 1) : -1;
            if (job < 0) fail($sformatf("ring %0d: slot without first", ring));
          end
          if (job >= 0) begin
            if (job_killed[job] == 1'b0 && ring_slots_seen[ring][job] > last_burst(jobs[job].nbins, ring))
              fail($sformatf("ring %0d job %0d: more slots than bursts", ring, job));
            record.pos = pos;
            record.job = job;
            record.index = ring_slots_seen[ring][job];
            record.checked = 1'b0;
            ring_slots_seen[ring][job]++;
            ring_queue[ring].push_back(record);
            if (ring == trace_ring)
              $display("%0d trace: slot %0d is job %0d index %0d", cycle, pos, job, record.index);
            ident_pos[ring] = (pos + 1) % RSY_RING_SLOTS;
          end
        end

        // read port, one request a cycle, data one cycle after its grant
        if (read_wait[ring] && pref_rd_dvalid[ring]) begin
          automatic record_t record = ring_queue[ring][read_record[ring]];
          automatic int bin0 = record.index * 128 + read_done[ring] * 16;
          automatic logic [RSY_RAM_DW-1:0] data = pref_rd_data[ring*RSY_RAM_DW+:RSY_RAM_DW];
          for (int bin = 0; bin < 16; bin++) begin
            automatic logic [15:0] expect_bin = mem16(jobs[record.job].addr + 40'(2 * (bin0 + bin)));
            if (data[bin*16+:16] !== expect_bin) begin
              fail($sformatf("ring %0d job %0d bin %0d: %h expected %h", ring, record.job,
                             bin0 + bin, data[bin*16+:16], expect_bin));
              break;
            end
          end
          words_checked++;
          read_wait[ring] = 1'b0;
          read_done[ring]++;
        end
        if (read_issued[ring]) begin
          if (pref_rd_grant[ring]) begin
            read_issued[ring] = 1'b0;
            read_wait[ring] = 1'b1;
            read_word[ring]++;
            lkp_rd_valid[ring] <= 1'b0;
          end else begin
            read_retries++;
          end
        end
        if (!read_issued[ring]) begin
          if (read_record[ring] < 0) begin
            for (int entry = 0; entry < ring_queue[ring].size(); entry++) begin
              if (!ring_queue[ring][entry].checked) begin
                read_record[ring] = entry;
                read_word[ring] = 0;
                read_done[ring] = 0;
                break;
              end
            end
          end
          if (read_record[ring] >= 0 &&
              slot_bit(pref_ring_landed, ring, ring_queue[ring][read_record[ring]].pos)) begin
            automatic record_t record = ring_queue[ring][read_record[ring]];
            automatic int words = (burst_len(jobs[record.job].nbins, ring, record.index) + 1) *
                WORDS_PER_BEAT;
            if (job_killed[record.job] || read_done[ring] >= words) begin
              if (!read_wait[ring]) begin
                ring_queue[ring][read_record[ring]].checked = 1'b1;
                read_record[ring] = -1;
              end
            end else if (read_word[ring] < words) begin
              read_issued[ring] = 1'b1;
              lkp_rd_valid[ring] <= 1'b1;
              lkp_rd_word[ring*RSY_RING_WORD_W+:RSY_RING_WORD_W] <= 6'(record.pos * 8 + read_word[ring]);
            end
          end
        end
      end
      issue_step();
    end
  end

  // emulated issue stage: every lane on the same output bin, one bin a cycle
  task automatic issue_step();
    begin
      lkp_ring_release <= '0;

      for (int job = 0; job < disp_next; job++) begin
        if (jobs[job].nbins == 0 && !job_ended[job]) begin
          job_ended[job] = 1'b1;
          done_cycle[job] = cycle;
        end
      end

      if (lane_job < 0) begin
        lane_job = nth_lane_job(lane_cursor);
        bin_k = 0;
        for (int ring = 0; ring < H; ring++) lane_drain[ring] = 1'b0;
      end

      if (lane_job >= 0 && lane_job < disp_next) begin
        automatic int nbins = jobs[lane_job].nbins;
        automatic bit all_ready = 1'b1;
        automatic bit all_drained = 1'b1;
        automatic bit ending = (bin_k >= nbins) || job_killed[lane_job];

        for (int ring = 0; ring < H; ring++) begin
          automatic bit front = ring_queue[ring].size() > 0;
          automatic bit drop_slot = 1'b0;
          automatic int rdptr = int'(pref_ring_rdptr[ring*RSY_SLOT_W+:RSY_SLOT_W]);

          if (front && release_cycle[ring] < cycle - 1 && ring_queue[ring][0].pos != rdptr)
            fail($sformatf("ring %0d: rdptr %0d, oldest slot %0d", ring, rdptr, ring_queue[ring][0].pos));
          if (front && ring_queue[ring][0].job != lane_job)
            front = 1'b0;

          if (ending) begin
            drop_slot = front && ring_queue[ring][0].checked;
            if (has_job(ring, lane_job) || (job_killed[lane_job] ? !job_freed[lane_job] :
                ring_slots_seen[ring][lane_job] != last_burst(nbins, ring) + 1))
              all_drained = 1'b0;
          end else begin
            automatic int low = int'((bin_k * (ring + 1)) >> RSY_LOG2H);
            automatic int high = (low + 1 > nbins - 1) ? nbins - 1 : low + 1;
            automatic int need = find_record(ring, lane_job, high >> 7);
            drop_slot = front && ring_queue[ring][0].checked && ring_queue[ring][0].index < (low >> 7);
            if (need < 0 || !ring_queue[ring][need].checked) begin
              if (all_ready) stall_ring[ring]++;
              all_ready = 1'b0;
            end
          end

          if (drop_slot && release_cycle[ring] < cycle - 1 && read_record[ring] != 0) begin
            lkp_ring_release[ring] <= 1'b1;
            release_cycle[ring] = cycle;
            void'(ring_queue[ring].pop_front());
            if (read_record[ring] > 0) read_record[ring]--;
          end
        end

        if (!ending && all_ready) bin_k++;
        if (ending && !job_ended[lane_job]) begin
          job_ended[lane_job] = 1'b1;
          done_cycle[lane_job] = cycle;
        end
        if (ending && all_drained) begin
          lane_cursor++;
          lane_job = -1;
        end
      end
    end
  endtask

  // end of test
  initial begin
    errors = 0;
    wait (rst_n);
    wait (job_count > 0);
    forever begin
      @(posedge clk);
      if (disp_next == job_count && !slot_busy[0] && !slot_busy[1] && desc_done == desc_reads &&
          lane_cursor == lanes_expected() && bursts.size() == 0) begin
        repeat (20) @(posedge clk);
        break;
      end
    end
    finish_checks();
    $finish;
  end

  function automatic int lanes_expected();
    int count = 0;
    for (int job = 0; job < job_count; job++) if (jobs[job].nbins != 0) count++;
    return count;
  endfunction

  task automatic finish_checks();
    if (pref_ring_alloc !== '0) fail("ring slots still allocated at the end");
    if (pref_job_idle !== '1) fail("job idle low at the end");
    if (count_bursts != spectrum_bursts)
      fail($sformatf("burst count %0d, %0d spectrum reads", count_bursts, spectrum_bursts));
    if (count_beats != beats_sent) fail($sformatf("beat count %0d, %0d beats", count_beats, beats_sent));
    for (int job = 0; job < job_count; job++) begin
      if (jobs[job].nbins == 0 || job_killed[job]) continue;
      for (int ring = 0; ring < H; ring++) begin
        if (ring_next_burst[ring][job] != last_burst(jobs[job].nbins, ring) + 1)
          fail($sformatf("ring %0d job %0d: %0d bursts, expected %0d", ring, job,
                         ring_next_burst[ring][job], last_burst(jobs[job].nbins, ring) + 1));
      end
    end
    for (int job = 0; job < job_count; job++) begin
      if (jobs[job].error_burst >= 0 && !job_killed[job]) fail("error burst did not fail its job");
    end
    if (desc_errors != desc_error_seen) fail("descriptor error response was not returned");
    begin
      automatic longint previous = 0;
      for (int job = 0; job < job_count; job++) begin
        if (jobs[job].nbins > 0) begin
          automatic longint begin_cycle = (disp_cycle[job] > previous) ? disp_cycle[job] : previous;
          if (job_killed[job])
            $display("job %0d: %0d bins, killed, ended %0d cycles after dispatch", job, jobs[job].nbins,
                     done_cycle[job] - disp_cycle[job]);
          else
            $display("job %0d: %0d bins, %0d cycles from dispatch or the previous job's last bin to its own, %0.3f bins/cycle",
                     job, jobs[job].nbins, done_cycle[job] - begin_cycle,
                     real'(jobs[job].nbins) / real'(done_cycle[job] - begin_cycle));
          previous = done_cycle[job];
        end
      end
    end
    if (rate_last > rate_first)
      $display("read data %0d bytes over %0d cycles: %0.1f B/cycle", rate_bytes,
               rate_last - rate_first, real'(rate_bytes) / real'(rate_last - rate_first));
    $display("%0d spectrum bursts, %0d beats, %0d descriptor reads (%0d with an error response), %0d ring words checked, %0d bursts outstanding at most",
             spectrum_bursts, beats_sent, desc_done, desc_error_seen, words_checked, max_outstanding);
    if (tag_cycles > 0)
      $display("while lanes ran: %0.1f bursts outstanding on average, all %0d tags busy in %0.1f%% of cycles, %0d lane read retries",
               real'(tag_sum) / real'(tag_cycles), RSY_TAGS, 100.0 * real'(tag_full) / real'(tag_cycles), read_retries);
    begin
      automatic string text = "issue stalls by first waiting ring:";
      for (int ring = 0; ring < H; ring++) if (stall_ring[ring] > 0) text = {text, $sformatf(" %0d:%0d", ring, stall_ring[ring])};
      $display("%s", text);
    end
    if (test_name == "rate" || test_name == "rate_full") begin
      automatic real rate = real'(jobs[0].nbins) / real'(done_cycle[0] - disp_cycle[0]);
      if (rate < 0.95) fail($sformatf("long job ran at %0.3f bins/cycle, under 0.95", rate));
    end
    if (test_name == "reset" && resets != 1) fail("the reset in mid-traffic did not happen");
    if (errors == 0) $display("TEST %s PASS", test_name);
    else $display("TEST %s FAIL: %0d errors", test_name, errors);
  endtask

endmodule

module rsy_datapath_lookup_tb;
  `include "rsy_params.vh"

  localparam H = RSY_H;
  localparam F = RSY_LOG2H;
  localparam PW = RSY_P_W;
  localparam BW = RSY_BIN_W;
  localparam NW = RSY_NBINS_W;
  localparam RS = RSY_RING_SLOTS;
  localparam SLOT_W = RSY_SLOT_W;
  localparam WORD_W = RSY_RING_WORD_W;
  localparam DW = RSY_RAM_DW;
  localparam JS = RSY_JOB_SLOTS;
  localparam int SLOT_BINS = RSY_SLOT_BINS;
  localparam int RING_BINS = RSY_RING_SLOTS * RSY_SLOT_BINS;
  localparam int B = RSY_BEAT_BINS;
  // issue register and four interpolation stages
  localparam int ISSUE_LATENCY = 5;

  typedef struct {
    int unsigned nbins;
    bit slot;
    bit kill_planned;
    int unsigned kill_delay;
    bit kill_running;
    bit killed;
    int unsigned kill_cycle;
    bit dispatched;
    int unsigned dispatch_cycle;
    bit finished;
    int unsigned finish_cycle;
    int unsigned charges;
    int unsigned charge_cycles;
    int unsigned first_out_cycle;
    int unsigned last_out_cycle;
  } job_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic [JS-1:0] slot_valid;
  logic [JS*NW-1:0] slot_nbins;
  logic [JS-1:0] slot_kill;
  logic [H*RS-1:0] ring_alloc;
  logic [H*RS-1:0] ring_landed;
  logic [H*RS-1:0] ring_first;
  logic [H*SLOT_W-1:0] ring_rdptr;
  wire [H-1:0] ring_release;
  wire [H-1:0] rd_valid;
  wire [H*WORD_W-1:0] rd_word;
  logic [H-1:0] rd_grant;
  logic [H-1:0] rd_dvalid;
  logic [H*DW-1:0] rd_data;
  logic [1:0] credit_return;
  wire term_valid;
  wire term_slot;
  wire [BW-1:0] term_bin;
  wire term_last;
  wire term_nodata;
  wire [H*PW-1:0] term_data;
  wire charge_valid;
  wire charge_slot;
  wire [RSY_CHARGE_W-1:0] charge_cycles;
  wire count_busy;
  wire count_stall_lane;
  wire count_stall_credit;

  rsy_lookup u_lookup (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .sched_slot_valid      (slot_valid),
    .sched_slot_nbins      (slot_nbins),
    .sched_slot_kill       (slot_kill),
    .pref_ring_alloc       (ring_alloc),
    .pref_ring_landed      (ring_landed),
    .pref_ring_first       (ring_first),
    .pref_ring_rdptr       (ring_rdptr),
    .lkp_ring_release      (ring_release),
    .lkp_rd_valid          (rd_valid),
    .lkp_rd_word           (rd_word),
    .pref_rd_grant         (rd_grant),
    .pref_rd_dvalid        (rd_dvalid),
    .pref_rd_data          (rd_data),
    .cand_credit_return    (credit_return),
    .lkp_term_valid        (term_valid),
    .lkp_term_slot         (term_slot),
    .lkp_term_bin          (term_bin),
    .lkp_term_last         (term_last),
    .lkp_term_nodata       (term_nodata),
    .lkp_term_data         (term_data),
    .lkp_charge_valid      (charge_valid),
    .lkp_charge_slot       (charge_slot),
    .lkp_charge_cycles     (charge_cycles),
    .lkp_count_busy        (count_busy),
    .lkp_count_stall_lane  (count_stall_lane),
    .lkp_count_stall_credit(count_stall_credit)
  );

  // test settings
  int unsigned job_count;
  int unsigned max_bins;
  int unsigned fixed_bins;
  int unsigned kill_percent;
  int unsigned zero_percent;
  int unsigned land_min;
  int unsigned land_max;
  int unsigned write_percent;
  int unsigned deny_percent;
  int unsigned alloc_permille;
  int unsigned credit_delay_max;
  int unsigned credit_gate;
  bit frontier;
  bit frontier_reached;
  int unsigned credits_returned;
  int unsigned kill_hold;
  int unsigned credit_hold_until;
  int unsigned free_delay_max;
  int unsigned min_rate_milli;
  int unsigned watchdog;

  job_t jobs[$];
  int unsigned power[int][$];
  int unsigned cycle;
  int unsigned errors;

  // reference term, from the specification's formula at the lowest level
  // (N = 2^L) that holds harmonic h
  function automatic int unsigned ref_term(input int job, input int unsigned k,
                                           input int unsigned lane_h);
    int unsigned n;
    int unsigned hh;
    longint unsigned x;
    int unsigned i;
    int unsigned f;
    int unsigned p0;
    int unsigned p1;
    longint unsigned num;
    int unsigned q;
    int unsigned r;
    n  = H;
    hh = lane_h;
    while (n > 2 && hh % 2 == 0) begin
      n  = n / 2;
      hh = hh / 2;
    end
    x   = longint'(k) * hh;
    i   = x / n;
    f   = x % n;
    p0  = power[job][i];
    p1  = (i + 1 == jobs[job].nbins) ? power[job][jobs[job].nbins-1] : power[job][i+1];
    num = longint'(n - f) * p0 + longint'(f) * p1;
    q   = num / n;
    r   = num % n;
    if (2 * r > n || (2 * r == n && q % 2 == 1)) q++;
    return q;
  endfunction

  // scheduler slots
  int next_dispatch;
  int slot_job[JS];
  int unsigned slot_free_at[JS];

  // rings
  bit r_alloc[H][RS];
  bit r_landed[H][RS];
  bit r_first[H][RS];
  int r_job[H][RS];
  int unsigned r_index[H][RS];
  int unsigned r_land_at[H][RS];
  int unsigned r_rdptr[H];
  int unsigned r_wrptr[H];
  int unsigned r_used[H];
  int unsigned ring_mem[H][RING_BINS];
  int gen_job[H];
  int unsigned gen_next[H];
  bit write_busy[H][2];
  int unsigned write_left[H];
  bit deny_now[H];
  bit pair_turn[H];

  function automatic int unsigned slots_needed(input int job, input int unsigned lane_h);
    longint unsigned last;
    last = (longint'(jobs[job].nbins - 1) * lane_h) / H + 1;
    if (last > jobs[job].nbins - 1) last = jobs[job].nbins - 1;
    return last / SLOT_BINS + 1;
  endfunction

  function automatic int unsigned last_needed(input int job, input int unsigned lane_h);
    longint unsigned last;
    last = (longint'(jobs[job].nbins - 1) * lane_h) / H + 1;
    if (last > jobs[job].nbins - 1) last = jobs[job].nbins - 1;
    return last;
  endfunction

  task automatic land_slot(input int ring, input int unsigned slot);
    int job;
    int unsigned last;
    job  = r_job[ring][slot];
    last = last_needed(job, ring + 1);
    for (int b = 0; b < SLOT_BINS; b++) begin
      int unsigned bin;
      bin = r_index[ring][slot] * SLOT_BINS + b;
      if (!jobs[job].killed && bin <= last) begin
        ring_mem[ring][slot*SLOT_BINS+b] = power[job][bin];
      end else begin
        ring_mem[ring][slot*SLOT_BINS+b] = $urandom_range(65535);
      end
    end
    r_landed[ring][slot] = 1'b1;
    if (frontier && ring == H - 1 && r_first[ring][slot] && job > 0 && jobs[0].killed &&
        !jobs[0].finished) begin
      frontier_reached = 1'b1;
    end
  endtask

  task automatic allocate(input int ring, input bit landed_now);
    int unsigned slot;
    slot = r_wrptr[ring];
    r_alloc[ring][slot] = 1'b1;
    r_landed[ring][slot] = 1'b0;
    r_first[ring][slot] = (gen_next[ring] == 0);
    r_job[ring][slot] = gen_job[ring];
    r_index[ring][slot] = gen_next[ring];
    r_land_at[ring][slot] = cycle + $urandom_range(land_max, land_min);
    r_wrptr[ring] = (slot + 1) % RS;
    r_used[ring]++;
    gen_next[ring]++;
    if (landed_now) land_slot(ring, slot);
  endtask

  // next job with bins at or after job, dispatched
  function automatic int next_bin_job(input int job);
    while (job < int'(jobs.size()) && jobs[job].dispatched && jobs[job].nbins == 0) job++;
    if (job < int'(jobs.size()) && jobs[job].dispatched) return job;
    return -1;
  endfunction

  int gen_cursor[H];

  task automatic ring_step();
    for (int ring = 0; ring < H; ring++) begin
      // landings
      for (int slot = 0; slot < RS; slot++) begin
        if (r_alloc[ring][slot] && !r_landed[ring][slot] && r_land_at[ring][slot] <= cycle) begin
          land_slot(ring, slot);
        end
      end

      // generator
      if (gen_job[ring] < 0) begin
        gen_job[ring]  = next_bin_job(gen_cursor[ring]);
        gen_next[ring] = 0;
      end
      if (gen_job[ring] >= 0 && r_used[ring] < RS && $urandom_range(999) < alloc_permille &&
          !frontier_hold(ring)) begin
        int job;
        job = gen_job[ring];
        if (jobs[job].killed) begin
          if (gen_next[ring] == 0) allocate(ring, 1'b1);
          gen_cursor[ring] = job + 1;
          gen_job[ring] = -1;
        end else begin
          allocate(ring, 1'b0);
          if (gen_next[ring] == slots_needed(job, ring + 1)) begin
            gen_cursor[ring] = job + 1;
            gen_job[ring] = -1;
          end
        end
      end
    end
  endtask

  function automatic bit job_reads_done(input int job);
    for (int ring = 0; ring < H; ring++) begin
      if (gen_job[ring] == job) return 1'b0;
      if (gen_cursor[ring] <= job && jobs[job].nbins != 0) return 1'b0;
      for (int slot = 0; slot < RS; slot++) begin
        if (r_alloc[ring][slot] && r_job[ring][slot] == job && !r_landed[ring][slot]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit all_landed();
    for (int ring = 0; ring < H; ring++) begin
      for (int slot = 0; slot < RS; slot++) begin
        if (r_alloc[ring][slot] && !r_landed[ring][slot]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // with CREDIT_GATE set, credits come back only in every other period of
  // that many cycles, so that issue stops for long stretches. KILL_HOLD
  // stops them for that many cycles after each kill, which keeps a killed
  // job in its lanes while the next job's slots arrive.
  function automatic bit credit_open();
    if (frontier && !jobs[0].killed && credits_returned >= 63) return 1'b0;
    return (credit_gate == 0 || (cycle / credit_gate) % 2 == 0) && cycle >= credit_hold_until;
  endfunction

  // FRONTIER: lane H of job 0 runs dry at the end of its first slot, credit
  // runs out behind it, and job 0 is killed there, so that the next job's
  // first slot lands in the ring while job 0 still has to end
  function automatic bit frontier_hold(input int ring);
    return frontier && ring == H - 1 && gen_job[ring] == 0 && gen_next[ring] >= 1 &&
        !jobs[0].killed;
  endfunction

  task automatic sched_step();
    for (int s = 0; s < JS; s++) begin
      int job;
      job = slot_job[s];
      if (job >= 0) begin
        // a kill is timed from dispatch, or from the job's first item so that
        // it meets a job that is issuing
        if (!jobs[job].killed && jobs[job].kill_planned &&
            (jobs[job].kill_running ?
             jobs[job].first_out_cycle != 0 &&
             cycle >= jobs[job].first_out_cycle + jobs[job].kill_delay :
             cycle >= jobs[job].dispatch_cycle + jobs[job].kill_delay)) begin
          jobs[job].killed = 1'b1;
          jobs[job].kill_cycle = cycle;
          credit_hold_until = cycle + kill_hold;
          slot_kill[s] <= 1'b1;
        end
        if (jobs[job].finished && cycle >= jobs[job].finish_cycle + slot_free_at[s] &&
            job_reads_done(
            job
          )) begin
          slot_valid[s] <= 1'b0;
          slot_kill[s]  <= 1'b0;
          slot_job[s] = -1;
        end
      end else if (next_dispatch < int'(jobs.size()) && next_dispatch % 2 == s &&
                   !slot_valid[s]) begin
        job = next_dispatch;
        slot_job[s] = job;
        slot_valid[s] <= 1'b1;
        slot_nbins[s*NW+:NW] <= NW'(jobs[job].nbins);
        slot_kill[s] <= 1'b0;
        jobs[job].dispatched = 1'b1;
        jobs[job].dispatch_cycle = cycle;
        slot_free_at[s] = $urandom_range(free_delay_max);
        next_dispatch++;
      end
    end
  endtask

  // lane reads: a router write wins the bank, and the two lanes of a pair
  // take turns
  always @(*) begin
    rd_grant = '0;
    for (int ring = 0; ring < H / 2; ring++) begin
      int partner;
      partner = H - 1 - ring;
      for (int bank = 0; bank < 2; bank++) begin
        bit want_a;
        bit want_b;
        want_a = rd_valid[ring] && rd_word[ring*WORD_W] == bank[0];
        want_b = rd_valid[partner] && rd_word[partner*WORD_W] == bank[0];
        if (!write_busy[ring][bank]) begin
          if (want_a && (!want_b || !pair_turn[ring])) rd_grant[ring] = 1'b1;
          else if (want_b) rd_grant[partner] = 1'b1;
        end
      end
    end
    for (int ring = 0; ring < H; ring++) begin
      if (rd_grant[ring] && deny_now[ring]) rd_grant[ring] = 1'b0;
    end
  end

  // credit returns
  int unsigned credit_due[$];

  // expected output
  int out_job;
  int unsigned out_bin;
  int unsigned items_out;
  int unsigned bins_out;
  int unsigned killed_seen;
  int unsigned zero_seen;
  int charge_job;
  longint unsigned total_charge;
  longint unsigned stall_credit_cycles;
  longint unsigned stall_lane_cycles;
  bit any_slot_valid_d;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (cycle > watchdog) begin
        $error("watchdog: %0d cycles, job %0d bin %0d", cycle, out_job, out_bin);
        $finish;
      end

      // releases
      for (int ring = 0; ring < H; ring++) begin
        if (ring_release[ring]) begin
          int unsigned slot;
          slot = r_rdptr[ring];
          if (!r_alloc[ring][slot] || !r_landed[ring][slot]) begin
            $error("ring %0d released slot %0d that has not landed", ring, slot);
            errors++;
          end
          r_alloc[ring][slot] = 1'b0;
          r_landed[ring][slot] = 1'b0;
          r_first[ring][slot] = 1'b0;
          r_rdptr[ring] = (slot + 1) % RS;
          r_used[ring]--;
        end
      end

      // reads
      for (int ring = 0; ring < H; ring++) begin
        rd_dvalid[ring] <= rd_grant[ring];
        if (rd_grant[ring]) begin
          int unsigned word;
          int unsigned slot;
          word = rd_word[ring*WORD_W+:WORD_W];
          slot = word / (SLOT_BINS / 16);
          if (!r_alloc[ring][slot] || !r_landed[ring][slot]) begin
            $error("ring %0d read word %0d of slot %0d before it landed", ring, word, slot);
            errors++;
          end
          for (int b = 0; b < 16; b++) begin
            rd_data[ring*DW+b*PW+:PW] <= PW'(ring_mem[ring][word*16+b]);
          end
          if (ring < H / 2) pair_turn[ring] <= !pair_turn[ring];
          else pair_turn[H-1-ring] <= !pair_turn[H-1-ring];
        end
      end
      for (int ring = 0; ring < H; ring++) begin
        // router writes come as whole bursts: one beat per cycle into both
        // banks of the pair (large build) or into alternate banks (small)
        if (write_left[ring] == 0 && $urandom_range(99) * RSY_BURST_BEATS < write_percent) begin
          write_left[ring] = RSY_BURST_BEATS;
        end
        if (write_left[ring] != 0) begin
          write_left[ring]--;
          write_busy[ring][0] <= (RSY_AXI_DW > DW) || (write_left[ring] % 2 == 0);
          write_busy[ring][1] <= (RSY_AXI_DW > DW) || (write_left[ring] % 2 == 1);
        end else begin
          write_busy[ring][0] <= 1'b0;
          write_busy[ring][1] <= 1'b0;
        end
        deny_now[ring] <= ($urandom_range(99) < deny_percent);
      end

      // event pulses: busy follows the slots by one cycle, and every charged
      // cycle is also a credit stall
      if (count_busy !== any_slot_valid_d) begin
        $error("busy pulse %0d with slots valid %0d the cycle before", count_busy,
               any_slot_valid_d);
        errors++;
      end
      any_slot_valid_d <= |slot_valid;
      if (count_stall_credit) stall_credit_cycles++;
      if (count_stall_lane) stall_lane_cycles++;
      if (count_stall_credit && count_stall_lane) begin
        $error("lane and credit stall in the same cycle");
        errors++;
      end

      // outputs
      if (term_valid) begin
        items_out++;
        credit_due.push_back(cycle + $urandom_range(credit_delay_max, 1));
        check_item();
      end
      begin
        int unsigned returned;
        returned = 0;
        while (returned < 2 && credit_due.size() > 0 && credit_due[0] <= cycle && credit_open()) begin
          void'(credit_due.pop_front());
          credits_returned++;
          returned++;
        end
        credit_return <= 2'(returned);
      end

      if (charge_valid) begin
        while (charge_job < int'(jobs.size()) && !jobs[charge_job].dispatched) charge_job++;
        if (charge_job >= int'(jobs.size())) begin
          $error("charge pulse with no job");
          errors++;
        end else begin
          if (charge_slot !== jobs[charge_job].slot) begin
            $error("charge of job %0d on slot %0d", charge_job, charge_slot);
            errors++;
          end
          if (charge_cycles > cycle - jobs[charge_job].dispatch_cycle) begin
            $error("job %0d charged %0d cycles, more than it was dispatched", charge_job,
                   charge_cycles);
            errors++;
          end
          jobs[charge_job].charges++;
          jobs[charge_job].charge_cycles = charge_cycles;
          total_charge += charge_cycles;
          charge_job++;
        end
      end

      sched_step();
      ring_step();
      for (int ring = 0; ring < H; ring++) begin
        for (int slot = 0; slot < RS; slot++) begin
          ring_alloc[ring*RS+slot]  <= r_alloc[ring][slot];
          ring_landed[ring*RS+slot] <= r_landed[ring][slot];
          ring_first[ring*RS+slot]  <= r_first[ring][slot];
        end
        ring_rdptr[ring*SLOT_W+:SLOT_W] <= SLOT_W'(r_rdptr[ring]);
      end
    end
  end

  task automatic check_item();
    job_t job;
    if (out_job >= int'(jobs.size())) begin
      $error("item after the last job");
      errors++;
      return;
    end
    job = jobs[out_job];
    if (term_slot !== job.slot || term_bin !== BW'(out_bin)) begin
      $error("item slot %0d bin %0d, expected job %0d slot %0d bin %0d", term_slot, term_bin,
             out_job, job.slot, out_bin);
      errors++;
    end
    if (out_bin == 0) jobs[out_job].first_out_cycle = cycle;
    if (term_nodata) begin
      if (!term_last) begin
        $error("nodata item without last, job %0d", out_job);
        errors++;
      end
      if (job.nbins != 0 && !job.killed) begin
        $error("job %0d ended early without a kill", out_job);
        errors++;
      end
      if (job.nbins == 0) zero_seen++;
      else killed_seen++;
    end else begin
      bins_out++;
      // no bin may be issued once the kill is seen, and a bin takes
      // ISSUE_LATENCY cycles from issue to the output
      if (job.killed && cycle > job.kill_cycle + ISSUE_LATENCY) begin
        $error("job %0d bin %0d issued after its kill", out_job, out_bin);
        errors++;
      end
      for (int lane_h = 1; lane_h <= H; lane_h++) begin
        int unsigned want;
        want = ref_term(out_job, out_bin, lane_h);
        if (term_data[(lane_h-1)*PW+:PW] !== PW'(want)) begin
          $error("job %0d bin %0d lane %0d term %0d, expected %0d", out_job, out_bin, lane_h,
                 term_data[(lane_h-1)*PW+:PW], want);
          errors++;
        end
      end
      if (term_last !== (out_bin == job.nbins - 1)) begin
        $error("job %0d bin %0d last %0d", out_job, out_bin, term_last);
        errors++;
      end
    end
    if (term_last) begin
      jobs[out_job].finished = 1'b1;
      jobs[out_job].finish_cycle = cycle;
      jobs[out_job].last_out_cycle = cycle;
      out_job++;
      out_bin = 0;
    end else begin
      out_bin++;
    end
  endtask

  task automatic make_jobs();
    for (int n = 0; n < int'(job_count); n++) begin
      job_t job;
      int unsigned mode;
      job = '{default: 0};
      job.slot = n[0];
      if (fixed_bins != 0) job.nbins = fixed_bins;
      else if ($urandom_range(99) < zero_percent) job.nbins = 0;
      else job.nbins = B * $urandom_range(max_bins / B, 1);
      job.kill_planned = (job.nbins != 0) && ($urandom_range(99) < kill_percent);
      job.kill_running = $urandom_range(1);
      job.kill_delay   = job.kill_running ? $urandom_range(job.nbins) : $urandom_range(job.nbins + 200);
      jobs.push_back(job);
      mode = $urandom_range(3);
      for (int b = 0; b < int'(job.nbins); b++) begin
        case (mode)
          0: power[n].push_back($urandom_range(65535));
          1: power[n].push_back($urandom_range(1) * 65535);
          2: power[n].push_back($urandom_range(600));
          default: power[n].push_back(b % 7 == 0 ? 65535 : $urandom_range(3));
        endcase
      end
    end
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "datapath_lookup";
    if (!$value$plusargs("JOBS=%d", job_count)) job_count = 60;
    if (!$value$plusargs("MAX_BINS=%d", max_bins)) max_bins = 2048;
    if (!$value$plusargs("BINS=%d", fixed_bins)) fixed_bins = 0;
    if (!$value$plusargs("KILL=%d", kill_percent)) kill_percent = 15;
    if (!$value$plusargs("ZERO=%d", zero_percent)) zero_percent = 10;
    if (!$value$plusargs("LAND_MIN=%d", land_min)) land_min = 5;
    if (!$value$plusargs("LAND_MAX=%d", land_max)) land_max = 120;
    if (!$value$plusargs("WRITE=%d", write_percent)) write_percent = 10;
    if (!$value$plusargs("DENY=%d", deny_percent)) deny_percent = 20;
    if (!$value$plusargs("ALLOC=%d", alloc_permille)) alloc_permille = 500;
    if (!$value$plusargs("CREDIT_DELAY=%d", credit_delay_max)) credit_delay_max = 40;
    if (!$value$plusargs("FREE_DELAY=%d", free_delay_max)) free_delay_max = 30;
    if (!$value$plusargs("CREDIT_GATE=%d", credit_gate)) credit_gate = 0;
    if (!$value$plusargs("KILL_HOLD=%d", kill_hold)) kill_hold = 0;
    frontier = $test$plusargs("FRONTIER");
    credits_returned = 0;
    frontier_reached = 1'b0;
    credit_hold_until = 0;
    if (!$value$plusargs("MIN_RATE=%d", min_rate_milli)) min_rate_milli = 0;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 4000000;

    slot_valid = '0;
    slot_nbins = '0;
    slot_kill = '0;
    ring_alloc = '0;
    ring_landed = '0;
    ring_first = '0;
    ring_rdptr = '0;
    credit_return = '0;
    rd_dvalid = '0;
    rd_data = '0;
    cycle = 0;
    errors = 0;
    next_dispatch = 0;
    out_job = 0;
    out_bin = 0;
    items_out = 0;
    bins_out = 0;
    killed_seen = 0;
    zero_seen = 0;
    charge_job = 0;
    total_charge = 0;
    stall_credit_cycles = 0;
    stall_lane_cycles = 0;
    any_slot_valid_d = 1'b0;
    for (int s = 0; s < JS; s++) slot_job[s] = -1;
    for (int ring = 0; ring < H; ring++) begin
      r_rdptr[ring] = 0;
      r_wrptr[ring] = 0;
      r_used[ring] = 0;
      gen_job[ring] = -1;
      gen_cursor[ring] = 0;
      gen_next[ring] = 0;
      pair_turn[ring] = 1'b0;
      deny_now[ring] = 1'b0;
      write_busy[ring][0] = 1'b0;
      write_left[ring] = 0;
      write_busy[ring][1] = 1'b0;
      for (int slot = 0; slot < RS; slot++) begin
        r_alloc[ring][slot]  = 1'b0;
        r_landed[ring][slot] = 1'b0;
        r_first[ring][slot]  = 1'b0;
      end
    end
    make_jobs();
    if (frontier) begin
      jobs[0].nbins = 1024;
      power[0].delete();
      for (int b = 0; b < 1024; b++) power[0].push_back($urandom_range(65535));
      jobs[0].kill_planned = 1'b1;
      jobs[0].kill_running = 1'b1;
      jobs[0].kill_delay = 400;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (out_job < int'(jobs.size())) @(posedge clk);
    // late landings of killed jobs still have to be released, and credits
    // still on their way back have to arrive
    while (credit_due.size() != 0 || !all_landed()) @(posedge clk);
    repeat (100) @(posedge clk);

    for (int ring = 0; ring < H; ring++) begin
      if (r_used[ring] != 0) begin
        $error("ring %0d still holds %0d slots after the last job", ring, r_used[ring]);
        errors++;
      end
    end
    for (int n = 0; n < int'(jobs.size()); n++) begin
      if (jobs[n].charges != 1) begin
        $error("job %0d had %0d charge pulses", n, jobs[n].charges);
        errors++;
      end
    end
    if (frontier && !frontier_reached) begin
      $error("the next job's first slot never landed behind the killed job");
      errors++;
    end
    if (u_lookup.credit_q !== RSY_CFIFO_DEPTH) begin
      $error("credit ended at %0d", u_lookup.credit_q);
      errors++;
    end

    $display(
      "lookup tb: %0d jobs (%0d killed early, %0d zero-bin), %0d items, %0d bins, %0d cycles, charged %0d",
      jobs.size(), killed_seen, zero_seen, items_out, bins_out, cycle, total_charge);
    $display("lookup tb: %0d cycles of lane stall, %0d of credit stall", stall_lane_cycles,
             stall_credit_cycles);
    if (total_charge > stall_credit_cycles) begin
      $error("%0d cycles charged but only %0d credit stalls counted", total_charge,
             stall_credit_cycles);
      errors++;
    end
    if (fixed_bins != 0) begin
      for (int n = 0; n < int'(jobs.size()); n++) begin
        int unsigned from_dispatch;
        int unsigned started;
        // a job dispatched behind a running one starts when that one ends
        started = jobs[n].dispatch_cycle;
        if (n > 0 && jobs[n-1].last_out_cycle > started) started = jobs[n-1].last_out_cycle;
        from_dispatch = jobs[n].last_out_cycle - started + 1;
        $display(
          "lookup tb: job %0d, %0d bins in %0d cycles from dispatch or the previous job's end to last item, %0d.%03d bins per cycle",
          n, jobs[n].nbins, from_dispatch, jobs[n].nbins / from_dispatch,
          (longint'(jobs[n].nbins) * 1000 / from_dispatch) % 1000);
        if (longint'(jobs[n].nbins) * 1000 < longint'(min_rate_milli) * from_dispatch) begin
          $error("job %0d below %0d milli-bins per cycle", n, min_rate_milli);
          errors++;
        end
      end
      begin
        int unsigned span;
        span = jobs[jobs.size()-1].last_out_cycle - jobs[0].dispatch_cycle + 1;
        $display("lookup tb: all jobs, %0d.%03d bins per cycle", bins_out / span,
                 (longint'(bins_out) * 1000 / span) % 1000);
        if (longint'(bins_out) * 1000 < longint'(min_rate_milli) * span) begin
          $error("back-to-back jobs below %0d milli-bins per cycle", min_rate_milli);
          errors++;
        end
      end
    end
    if (errors != 0) $fatal(1, "lookup tb: %0d errors", errors);
    $display("TEST %0s PASS", test_name);
    $finish;
  end

endmodule

// top-level tests, included in the body of rsy_tb

localparam int unsigned LEVELS = RSY_LEVELS;
localparam int unsigned BINS_PER_BEAT = RSY_BEAT_BINS;

// helpers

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

task automatic reset_block(int unsigned cycles);
  rst_n = 0;
  repeat (cycles) @(posedge clk);
  @(negedge clk);
  rst_n = 1;
  repeat (3) @(posedge clk);
endtask

function automatic int unsigned isqrt(int unsigned value);
  int unsigned root = 0;
  while ((root + 1) * (root + 1) <= value) root++;
  return root;
endfunction

// noise thresholds: mean plus sigmas standard deviations of an N-term sum
function automatic void noise_thresholds(int unsigned sigmas, ref int unsigned thresh[]);
  thresh = new[LEVELS];
  for (int level = 1; level <= LEVELS; level++) begin
    int unsigned n = 1 << level;
    thresh[level-1] = 256 * n + sigmas * 256 * isqrt(n * 100) / 10;
  end
endfunction

function automatic void flat_thresholds(int unsigned value, ref int unsigned thresh[]);
  thresh = new[LEVELS];
  foreach (thresh[i]) thresh[i] = value;
endfunction

function automatic int unsigned log2_ceil(longint unsigned value);
  int unsigned result = 0;
  while ((64'd1 << result) < value) result++;
  return result;
endfunction

function automatic void clamp_low(ref int unsigned power[], input int unsigned floor_value);
  foreach (power[i]) if (power[i] < floor_value) power[i] = floor_value;
endfunction

function automatic void noisy_pulsar(int unsigned nbins, ref int unsigned power[]);
  real fundamental;
  gen.noise(nbins, power);
  fundamental = 3.0 + real'(host.random.range(0, 1000)) * nbins / 64000.0;
  gen.add_pulsar(power, fundamental, 2.0 + host.random.range(0, 40) / 10.0, RSY_H);
endfunction

task automatic start_queue(int unsigned queue, int unsigned cand_size_log2, int unsigned quota,
                           int unsigned quantum = 4096, longint unsigned cand_offset = 0);
  host.setup_queue(queue, 4, cand_size_log2, quantum, quota, cand_offset);
  host.enable(queue);
endtask

task automatic run_jobs();
  host.run_until_done();
  foreach (host.queues[q]) host.queues[q].write_errors = u_hbm.error_responses[q];
  host.final_checks();
endtask

// the spectrum reads of every completed job, against the generators' pattern. A job ended
// early may have issued any part of its reads.
task automatic check_bursts();
  int unsigned exact[bit [47:0]];
  int unsigned optional[bit [47:0]];
  foreach (host.completed[i]) begin
    rsy_job job = host.completed[i];
    if (!job.valid) continue;
    if (job.status == RSY_ST_READ_ERROR || job.status == RSY_ST_ABORTED)
      host.expected_bursts(job, optional);
    else host.expected_bursts(job, exact);
  end
  foreach (exact[key]) begin
    int unsigned seen = u_hbm.burst_log.exists(key) ? u_hbm.burst_log[key] : 0;
    int unsigned most = exact[key] + (optional.exists(key) ? optional[key] : 0);
    if (seen < exact[key] || seen > most)
      fail($sformatf(
           "spectrum burst 0x%0h of %0d beats read %0d times, expected %0d to %0d",
           key[47:8],
           key[7:0],
           seen,
           exact[key],
           most
           ));
  end
  foreach (u_hbm.burst_log[key]) begin
    int unsigned most = optional.exists(key) ? optional[key] : 0;
    if (!exact.exists(key) && u_hbm.burst_log[key] > most)
      fail($sformatf(
           "spectrum burst 0x%0h of %0d beats read %0d times, expected at most %0d",
           key[47:8],
           key[7:0],
           u_hbm.burst_log[key],
           most
           ));
  end
endtask

task automatic check_read_counters();
  bit [31:0] low;
  bit [31:0] high;
  host.apb.read_ok(RSY_REG_READ_BURSTS_LO, low);
  host.apb.read_ok(RSY_REG_READ_BURSTS_HI, high);
  require({high, low} == u_hbm.spectrum_bursts, $sformatf(
          "READ_BURSTS %0d, memory saw %0d", {high, low}, u_hbm.spectrum_bursts));
  host.apb.read_ok(RSY_REG_READ_BEATS_LO, low);
  host.apb.read_ok(RSY_REG_READ_BEATS_HI, high);
  require({high, low} == u_hbm.r_beats, $sformatf(
          "READ_BEATS %0d, memory saw %0d", {high, low}, u_hbm.r_beats));
endtask

task automatic closing_checks();
  check_bursts();
  check_read_counters();
  require(host.jobs_checked > 0, "no job was checked");
  $display("%0s: %0d jobs and %0d records checked in %0d cycles", test_name, host.jobs_checked,
           host.records_checked, cycles);
  $display("memory: %0d spectrum bursts, %0d descriptor reads, peak %0d reads and %0d writes open",
           u_hbm.spectrum_bursts, u_hbm.descriptor_bursts, u_hbm.max_spectrum_outstanding,
           u_hbm.max_write_outstanding);
endtask

// observed sums of a job that recorded every bin on every level
task automatic float_check(rsy_job job, string name);
  int unsigned observed[][];
  string path;
  int status;
  observed = new[LEVELS];
  foreach (observed[l]) begin
    observed[l] = new[job.nbins];
    foreach (observed[l, k]) observed[l][k] = '1;
  end
  foreach (job.observed[i]) begin
    if (job.observed[i].level >= 1 && job.observed[i].level <= LEVELS
        && job.observed[i].bin < job.nbins)
      observed[job.observed[i].level-1][job.observed[i].bin] = job.observed[i].sum;
  end
  foreach (observed[l, k])
    if (observed[l][k] == '1) begin
      fail($sformatf("%0s: no record for bin %0d level %0d", name, k, l + 1));
      return;
    end
  void'($system({"mkdir -p ", out_dir}));
  path = $sformatf("%0s/%0s_%0s_%0d_%0s.sums", out_dir, test_name, build_name, seed, name);
  host.model.dump_for_float_check(path, job.spectrum.power, observed);
  $display("FLOATCHECK %0s", path);
  status = $system({"python3 dv/models/rsy_float_model.py ", path});
  require(status == 0, $sformatf("float64 check of %0s failed (status %0d)", name, status));
endtask

// every sum of every level is a record
task automatic test_all_sums();
  int unsigned nbins = 64 * BINS_PER_BEAT;
  int unsigned power[];
  int unsigned thresh[];
  rsy_job jobs[2];
  rsy_spectrum spectrum;

  flat_thresholds(0, thresh);
  start_queue(0, log2_ceil(nbins * LEVELS), nbins * LEVELS);

  noisy_pulsar(nbins, power);
  clamp_low(power, 1);
  spectrum = host.new_spectrum(power);
  jobs[0] = host.new_job(0, spectrum, 1, thresh);

  power = new[nbins];
  foreach (power[i]) power[i] = host.random.range(1, 65535);
  for (int i = nbins - 64; i < nbins; i++) power[i] = 65535;
  spectrum = host.new_spectrum(power);
  jobs[1]  = host.new_job(0, spectrum, 1, thresh);

  foreach (jobs[j]) begin
    jobs[j].keep_records = 1;
    host.post(jobs[j]);
    require(jobs[j].accepted.size() == nbins * LEVELS, "model does not give every sum");
  end
  run_jobs();
  float_check(jobs[0], "noise");
  float_check(jobs[1], "full_range");
  closing_checks();
endtask

// noise and pulsars at every window width
task automatic test_random_spectra();
  int unsigned thresh[];
  host.use_irq = 1;
  start_queue(0, 13, 4096, 4096, 64 * 7);
  start_queue(1, 13, 4096);
  for (int window = 1; window <= 8; window++) begin
    int unsigned nbins = BINS_PER_BEAT * host.random.range(8, 96);
    int unsigned power[];
    rsy_job job;
    noisy_pulsar(nbins, power);
    if (window % 3 == 0) gen.add_pulsar(power, 7.25 + window, 5.0, RSY_H / 2);
    noise_thresholds(3 + window % 3, thresh);
    job = host.new_job(window % 2, host.new_spectrum(power), window, thresh);
    host.post(job);
  end
  run_jobs();
  closing_checks();
endtask

// extreme last bins, reads stop at the spectrum end
task automatic test_end_clamp();
  int unsigned sizes [ $];
  int unsigned thresh[];
  sizes.push_back(BINS_PER_BEAT);
  sizes.push_back(3 * BINS_PER_BEAT);
  sizes.push_back(128 + BINS_PER_BEAT);
  sizes.push_back(1024);
  sizes.push_back(1024 - BINS_PER_BEAT);
  start_queue(0, 15, 32768);
  foreach (sizes[s]) begin
    for (int shape = 0; shape < 3; shape++) begin
      int unsigned nbins = sizes[s];
      int unsigned power[] = new[nbins];
      longint unsigned offset = 0;
      rsy_job job;
      foreach (power[i]) power[i] = 0;
      case (shape)
        0: for (int i = nbins - 3; i < nbins; i++) power[i] = 65535;
        1: foreach (power[i]) power[i] = 65535;
        default: begin
          foreach (power[i]) power[i] = host.random.range(0, 300);
          power[nbins-1] = 65535;
          power[nbins-2] = 0;
        end
      endcase
      // end the spectrum on a 4 KB boundary where the alignment allows it
      if ((2 * nbins) % 256 == 0) offset = (4096 - (2 * nbins) % 4096) % 4096;
      flat_thresholds(shape == 2 ? 0 : 1, thresh);
      job = host.new_job(0, host.new_spectrum(power, offset), shape == 1 ? 8 : 1, thresh);
      host.post(job);
    end
  end
  run_jobs();
  closing_checks();
endtask

// directed values in the bins below N
task automatic test_low_bins();
  int unsigned nbins = 4 * BINS_PER_BEAT;
  int unsigned thresh[];
  int unsigned windows[3] = '{1, 3, 8};
  start_queue(0, 12, 4096);
  for (int shape = 0; shape < 4; shape++) begin
    foreach (windows[w]) begin
      int unsigned power[] = new[nbins];
      rsy_job job;
      case (shape)
        0: gen.ramp(nbins, power, 0, 1);
        1: foreach (power[i]) power[i] = (i % 2) ? 65535 : 0;
        2: foreach (power[i]) power[i] = (i * 7919 + 13) & 16'hffff;
        default: begin
          foreach (power[i]) power[i] = 0;
          power[0] = 65535;
          power[1] = 1;
          power[2] = 3;
          power[RSY_H-1] = 40000;
          power[RSY_H] = 257;
        end
      endcase
      flat_thresholds(windows[w] == 1 ? 0 : 100, thresh);
      job = host.new_job(0, host.new_spectrum(power), windows[w], thresh);
      host.post(job);
    end
  end
  run_jobs();
  closing_checks();
endtask

// plateaus and neighbours at the window edge
task automatic test_plateau_edges();
  int unsigned nbins = 8 * BINS_PER_BEAT;
  int unsigned thresh[];
  start_queue(0, 12, 4096);
  for (int window = 1; window <= 8; window++) begin
    int unsigned left = window / 2;
    int unsigned right = window - 1 - window / 2;
    for (int shape = 0; shape < 3; shape++) begin
      int unsigned power[] = new[nbins];
      rsy_job job;
      case (shape)
        0: gen.constant(nbins, power, 300);
        1: begin
          gen.constant(nbins, power, 10);
          gen.plateau(power, 0, window, 5000);
          gen.plateau(power, nbins - window, window, 5000);
          gen.plateau(power, nbins / 2, window + 1, 4000);
        end
        default: begin
          int unsigned center = nbins / 2 + 5;
          gen.constant(nbins, power, 10);
          power[center] = 6000;
          power[center-left] = 6000;
          if (center + right + 1 < nbins) power[center+right+1] = 6001;
          power[nbins/4] = 5000;
          power[nbins/4+right] = 5000;
          power[nbins/4-left-1] = 5001;
          power[0] = 7000;
          power[1] = 7000;
          power[nbins-1] = 7000;
          power[nbins-2] = 7000;
        end
      endcase
      flat_thresholds(0, thresh);
      if (shape != 0) for (int l = 0; l < LEVELS; l++) thresh[l] = 20 << (l + 1);
      job = host.new_job(0, host.new_spectrum(power), window, thresh);
      host.post(job);
    end
  end
  run_jobs();
  closing_checks();
endtask

// spectra of one beat
task automatic test_smallest();
  int unsigned thresh[];
  start_queue(0, 10, 1024);
  for (int variant = 0; variant < 4; variant++) begin
    int unsigned power[];
    rsy_job job;
    noisy_pulsar(BINS_PER_BEAT, power);
    case (variant)
      0: flat_thresholds(0, thresh);
      1: noise_thresholds(1, thresh);
      2: begin
        gen.plateau(power, 3, 4, 9000);
        flat_thresholds(100, thresh);
      end
      default: flat_thresholds(24'hffffff, thresh);
    endcase
    job = host.new_job(0, host.new_spectrum(power), variant == 0 ? 1 : 2 * variant + 2, thresh);
    // nothing passes the threshold, so the job is never held for credit
    if (variant == 3) job.check_charge = 1;
    host.post(job);
  end
  run_jobs();
  closing_checks();
endtask

`ifndef RSY_NETLIST
// window changes between back-to-back jobs, with issue stalls at the boundary
task automatic test_back_to_back_w();
  int unsigned windows[8] = '{8, 1, 1, 8, 8, 1, 3, 8};
  bit flood[8] = '{0, 0, 1, 0, 0, 1, 0, 0};
  int unsigned thresh[];
  int unsigned boundary = 0;
  int unsigned stalled_boundaries = 0;
  int unsigned both_busy_cycles = 0;
  int unsigned overlapped_boundaries = 0;
  int unsigned credit_boundary_cycles = 0;
  int unsigned lane_boundary_cycles = 0;

  // two quotas fit in the ring with room for a flooding job's records, so the next job is
  // dispatched while the previous one is still in the datapath
  start_queue(0, 16, 16000);
  foreach (windows[j]) begin
    int unsigned nbins = BINS_PER_BEAT * host.random.range(16, 40);
    int unsigned power[];
    rsy_job job;
    noisy_pulsar(nbins, power);
    // peaks at both ends meet the neighbouring job in the peak window
    power[0] = 30000;
    power[1] = 30000;
    power[nbins-1] = 30000;
    power[nbins-2] = 29000;
    if (flood[j]) flat_thresholds(0, thresh);
    else noise_thresholds(3, thresh);
    job = host.new_job(0, host.new_spectrum(power), windows[j], thresh);
    host.post(job, 0);
  end

  fork
    begin : stalls
      int unsigned items_after = 0;
      int unsigned idle = 0;
      bit watching = 0;
      bit at_boundary = 0;
      bit flooding;
      forever begin
        @(posedge clk);
        if (u_dut.sched_slot_valid === 2'b11) both_busy_cycles++;

        // issue stalls while the next job already holds the other slot
        if (at_boundary) begin
          if (u_dut.lkp_count_stall_credit === 1'b1) credit_boundary_cycles++;
          if (u_dut.lkp_count_stall_lane === 1'b1) lane_boundary_cycles++;
        end
        if (u_dut.lkp_term_valid === 1'b1) at_boundary = 0;

        // idle issue cycles from a job's last item to the eighth item of the next
        if (watching) begin
          if (u_dut.lkp_term_valid !== 1'b1) idle++;
          else if (++items_after == 8) begin
            watching = 0;
            if (idle > 0) stalled_boundaries++;
          end
        end

        // a flooding job keeps its reads running and slows the writes instead, so that issue
        // waits for credit rather than for a lane when the next job starts
        if (u_dut.lkp_term_valid === 1'b1 && u_dut.lkp_term_last === 1'b1) begin
          if (u_dut.sched_slot_valid[!u_dut.lkp_term_slot] === 1'b1) begin
            overlapped_boundaries++;
            at_boundary = 1;
          end
          if (boundary < 8 && !flood[boundary]) u_hbm.stall_reads(100 + 150 * (boundary % 4));
          boundary++;
          watching = 1;
          items_after = 0;
          idle = 0;
        end
        flooding = boundary < 8 && flood[boundary];
        if (u_dut.sched_disp_valid === 1'b1 && boundary % 2 == 1 && !flooding)
          u_hbm.stall_reads(200);
        if (flooding || (watching && boundary > 0 && flood[boundary-1]))
          u_hbm.w_ready_percent = 10;
        else u_hbm.w_ready_percent = 80;
      end
    end
    begin
      host.ring(0);
      run_jobs();
    end
  join_any
  disable stalls;
  u_hbm.w_ready_percent = 80;

  $display("%0s: issue stalled at %0d of %0d job boundaries, %0d with the next job dispatched",
           test_name, stalled_boundaries, boundary - 1, overlapped_boundaries);
  $display("%0s: %0d cycles with both slots busy, %0d credit and %0d lane stalls at a boundary",
           test_name, both_busy_cycles, credit_boundary_cycles, lane_boundary_cycles);
  require(boundary >= 8, $sformatf("saw %0d job ends at issue", boundary));
  require(stalled_boundaries >= 2, "the stimulus stalled issue at fewer than two boundaries");
  require(both_busy_cycles > 0, "the two job slots were never busy together");
  require(overlapped_boundaries >= 2, "fewer than two jobs ended with the next one dispatched");
  require(credit_boundary_cycles > 0, "issue never waited for credit at a job boundary");
  closing_checks();
endtask
`endif

// every level fires on the same bins
task automatic test_all_levels();
  int unsigned nbins = 128 * BINS_PER_BEAT;
  int unsigned power[];
  int unsigned thresh[];
  rsy_job job;
  bit found = 0;
  start_queue(0, log2_ceil(nbins * LEVELS), nbins * LEVELS);

  noisy_pulsar(nbins, power);
  clamp_low(power, 1);
  flat_thresholds(0, thresh);
  job = host.new_job(0, host.new_spectrum(power), 1, thresh);
  host.post(job);
  require(job.accepted.size() == nbins * LEVELS, "zero thresholds do not give every sum");

  power = new[nbins];
  foreach (power[i]) power[i] = 0;
  gen.add_pulsar(power, 64.0, 100.0, RSY_H);
  for (int l = 0; l < LEVELS; l++) thresh[l] = 200 << l;
  job = host.new_job(0, host.new_spectrum(power), 1, thresh);
  host.post(job);
  foreach (job.accepted[i])
    if (job.accepted[i].level == LEVELS && i >= LEVELS - 1
        && job.accepted[i-LEVELS+1].bin == job.accepted[i].bin)
      found = 1;
  require(found, "no bin fires on every level in the pulsar job");

  run_jobs();
  closing_checks();
endtask

// a small quota on a flooding job, then ordinary jobs
task automatic test_quota_then_ordinary();
  int unsigned nbins = 32 * BINS_PER_BEAT;
  int unsigned power[];
  int unsigned thresh[];
  rsy_job job;
  rsy_spectrum spectrum;

  start_queue(0, 14, 100);
  noisy_pulsar(nbins, power);
  clamp_low(power, 1);
  spectrum = host.new_spectrum(power);
  flat_thresholds(0, thresh);
  job = host.new_job(0, spectrum, 1, thresh);
  host.post(job);
  require(job.dropped == nbins * LEVELS - 100, "model drop count");
  noise_thresholds(3, thresh);
  job = host.new_job(0, spectrum, 4, thresh);
  host.post(job);
  host.run_until_done();

  // the quota runs out on the last record of the job, then one short of it
  flat_thresholds(0, thresh);
  host.set_quota(0, nbins * LEVELS);
  job = host.new_job(0, spectrum, 1, thresh);
  host.post(job);
  host.run_until_done();
  host.set_quota(0, nbins * LEVELS - 1);
  job = host.new_job(0, spectrum, 1, thresh);
  host.post(job);
  require(job.dropped == 1, "model drop count at the last bin");
  noise_thresholds(2, thresh);
  job = host.new_job(0, spectrum, 2, thresh);
  host.post(job);
  run_jobs();
  closing_checks();
endtask

// reset in mid-traffic, then an access in the first cycles after it
task automatic test_reset_mid_traffic();
  int unsigned thresh[];
  for (int round = 0; round < 4; round++) begin
    bit [31:0] data;
    bit slverr;
    int unsigned posted = 0;

    start_queue(0, 14, 8192);
    start_queue(1, 14, 8192);
    for (int j = 0; j < 4; j++) begin
      int unsigned power[];
      rsy_job job;
      noisy_pulsar(BINS_PER_BEAT * 48, power);
      flat_thresholds(j % 2 ? 0 : 600, thresh);
      job = host.new_job(j % 2, host.new_spectrum(power), 1 + j, thresh);
      host.post(job);
    end

    progress($sformatf("round %0d", round));
    while (u_hbm.w_beats < 20 + 30 * round || u_hbm.r_beats < 100) @(posedge clk);
    repeat (host.random.range(0, 50)) @(posedge clk);
    #(CLOCK_HALF / 3);
    rst_n = 0;
    repeat (4 + round) @(posedge clk);
    require(u_dut.axi_arvalid === 1'b0 && u_dut.axi_awvalid === 1'b0, "valid not cleared in reset");

    // an access in the first cycles after rst_n rises
    host.apb.expect_one_wait = 0;
    @(negedge clk);
    rst_n = 1;
    repeat (round) @(posedge clk);
    host.apb.read(RSY_REG_ID, data, slverr);
    require(!slverr && data == {24'h525359, RSY_BUILD_ID}, $sformatf(
            "ID read %0d cycles after reset gave 0x%08h, PSLVERR %0d", round, data, slverr));
    require(host.apb.last_waits <= 4, $sformatf(
            "first access waited %0d cycles", host.apb.last_waits));
    host.apb.expect_one_wait = 1;
    host.apb.write_ok(queue_register(0, RSY_QR_QUANTUM), 32'h1234);
    host.apb.read_expect(queue_register(0, RSY_QR_QUANTUM), 32'h1234, "QUANTUM after reset");
    host.apb.read_expect(queue_register(0, RSY_QR_STATUS), 32'h2, "QSTATUS after reset");
    host.apb.read_expect(queue_register(0, RSY_QR_DESC_HEAD), 0, "DESC_HEAD after reset");
    host.apb.read_expect(queue_register(1, RSY_QR_CAND_TAIL), 0, "CAND_TAIL after reset");
    host.apb.read_expect(queue_register(1, RSY_QR_JOBS), 0, "JOBS after reset");
    host.apb.read_expect(RSY_REG_READ_BURSTS_LO, 0, "READ_BURSTS after reset");

    // no AXI request before a queue is enabled
    repeat (50) @(posedge clk);
    require(u_hbm.reads.size() == 0 && u_hbm.write_address.size() == 0,
            "AXI request after reset with no queue enabled");
    host.forget_queues();
    u_hbm.clear_log();
    u_hbm.spectrum_bursts = 0;
    u_hbm.r_beats = 0;
  end

  // a clean run after the last reset
  start_queue(0, 14, 8192);
  for (int j = 0; j < 3; j++) begin
    int unsigned power[];
    rsy_job job;
    noisy_pulsar(BINS_PER_BEAT * 32, power);
    noise_thresholds(3, thresh);
    job = host.new_job(0, host.new_spectrum(power), 2 * j + 1, thresh);
    host.post(job);
  end
  run_jobs();
  closing_checks();
endtask

`ifndef RSY_NETLIST
// random initial state, checked before reset
task automatic check_random_start();
  bit applied = 0;
  if (!$test$plusargs("RANDOM_INIT")) begin
    fail("random_init runs only with +RANDOM_INIT and the simulator's random start state");
    return;
  end
  #1;
  if (!$isunknown(u_dut.hsum_sum) && u_dut.hsum_sum != 0) applied = 1;
  if (!$isunknown(u_dut.lkp_term_data) && u_dut.lkp_term_data != 0) applied = 1;
  if (!$isunknown(u_dut.peak_sum) && u_dut.peak_sum != 0) applied = 1;
  if (!$isunknown(u_dut.pref_rd_data) && u_dut.pref_rd_data != 0) applied = 1;
  if (!$isunknown(u_dut.rtn_wr_data) && u_dut.rtn_wr_data != 0) applied = 1;
  if (!applied) fail("no datapath register holds a random start value");
endtask

task automatic test_random_init();
  int unsigned thresh[];
  start_queue(0, 13, 4096);
  start_queue(1, 13, 4096);
  for (int j = 0; j < 4; j++) begin
    int unsigned power[];
    rsy_job job;
    noisy_pulsar(BINS_PER_BEAT * host.random.range(8, 64), power);
    noise_thresholds(3, thresh);
    job = host.new_job(j % 2, host.new_spectrum(power), 2 * j + 1, thresh);
    host.post(job);
  end
  run_jobs();
  closing_checks();
endtask
`endif

// bins per cycle on 2^20-bin spectra at full memory latency
task automatic test_throughput(int unsigned jobs);
  int unsigned nbins = 1 << 20;
  int unsigned power[];
  int unsigned thresh[];
  rsy_spectrum spectrum;
  real rate;
  longint unsigned total_bins = 0;

  require(u_hbm.latency_min == 200 && u_hbm.latency_max == 450 && u_hbm.r_stall_percent == 25,
          "throughput needs the full memory latency and stalls");
  watchdog_limit   = cycles + jobs * 2 * nbins + 100000;
  host.poll_cycles = 4096;
  // the ring holds two quotas, so the second job can be dispatched while the first runs
  start_queue(0, 16, 32768, nbins);
  noisy_pulsar(nbins, power);
  spectrum = host.new_spectrum(power);
  noise_thresholds(6, thresh);
  timings.delete();
  for (int j = 0; j < jobs; j++) begin
    rsy_job job = host.new_job(0, spectrum, 4, thresh);
    host.post(job, 0);
  end
  host.ring(0);
  run_jobs();
  closing_checks();

  require(timings.size() == jobs, $sformatf("%0d jobs timed", timings.size()));
  if (timings.size() == jobs) begin
    foreach (timings[j]) begin
      total_bins += timings[j].bin_count;
      $display("job %0d: %0d bins from cycle %0d to %0d", j, timings[j].bin_count,
               timings[j].dispatch, timings[j].last);
    end
    require(total_bins == jobs * nbins, $sformatf("%0d bins left the adder", total_bins));
    rate = real'(total_bins) / real'(timings[jobs-1].last - timings[0].dispatch + 1);
    $display("THROUGHPUT %0s %0.4f", build_name, rate);
    require(rate >= 0.95, $sformatf("throughput %0.4f below 0.95", rate));
  end
endtask

// reset values, access types and PSLVERR
typedef enum {
  RO,
  RW,
  W1C,
  CTRL
} access_t;

typedef struct {
  bit [6:0] offset;
  access_t access;
  bit [31:0] reset;
  bit [31:0] mask;
  string name;
} register_t;

task automatic expect_error(bit write, bit [15:0] address, bit [31:0] data, string what);
  bit [31:0] rdata;
  bit slverr;
  host.apb.access(write, address, data, rdata, slverr);
  require(slverr, $sformatf("%0s at 0x%04h completed without PSLVERR", what, address));
  require(rdata == 0, $sformatf("%0s at 0x%04h read 0x%08h with PSLVERR", what, address, rdata));
endtask

task automatic test_registers();
  register_t globals[$];
  register_t per_queue[$];
  bit [31:0] config_value = {
    8'(BEAT_BYTES), 3'b000, 5'(RSY_BIN_W), 4'(RSY_QUEUES), 4'(RSY_LEVELS), 8'(RSY_H)
  };
  bit [31:0] data;
  bit slverr;
  int unsigned thresh[];
  int unsigned power[];
  rsy_job job;

  globals = '{
      '{RSY_REG_ID, RO, {24'h525359, RSY_BUILD_ID}, 0, "ID"},
      '{RSY_REG_CONFIG, RO, config_value, 0, "CONFIG"},
      '{RSY_REG_INTERVAL, RW, 0, 32'hffffffff, "INTERVAL"},
      '{RSY_REG_IRQ_SUMMARY, RO, 0, 0, "IRQ_SUMMARY"},
      '{RSY_REG_BUSY_LO, RO, 0, 0, "BUSY_LO"},
      '{RSY_REG_BUSY_HI, RO, 0, 0, "BUSY_HI"},
      '{RSY_REG_STALL_LANE_LO, RO, 0, 0, "STALL_LANE_LO"},
      '{RSY_REG_STALL_LANE_HI, RO, 0, 0, "STALL_LANE_HI"},
      '{RSY_REG_STALL_CREDIT_LO, RO, 0, 0, "STALL_CREDIT_LO"},
      '{RSY_REG_STALL_CREDIT_HI, RO, 0, 0, "STALL_CREDIT_HI"},
      '{RSY_REG_READ_BURSTS_LO, RO, 0, 0, "READ_BURSTS_LO"},
      '{RSY_REG_READ_BURSTS_HI, RO, 0, 0, "READ_BURSTS_HI"},
      '{RSY_REG_READ_BEATS_LO, RO, 0, 0, "READ_BEATS_LO"},
      '{RSY_REG_READ_BEATS_HI, RO, 0, 0, "READ_BEATS_HI"}
  };
  per_queue = '{
      '{RSY_QR_CTRL, CTRL, 0, 32'h3, "QCTRL"},
      '{RSY_QR_STATUS, RO, 32'h2, 0, "QSTATUS"},
      '{RSY_QR_DESC_BASE_LO, RW, 0, 32'hffffffc0, "DESC_BASE_LO"},
      '{RSY_QR_DESC_BASE_HI, RW, 0, 32'hff, "DESC_BASE_HI"},
      '{RSY_QR_DESC_SIZE, RW, 1, 32'hf, "DESC_SIZE"},
      '{RSY_QR_DESC_TAIL, RW, 0, 32'hffff, "DESC_TAIL"},
      '{RSY_QR_DESC_HEAD, RO, 0, 0, "DESC_HEAD"},
      '{RSY_QR_QUANTUM, RW, RSY_QUANTUM_RESET, 32'hffffff, "QUANTUM"},
      '{RSY_QR_CAND_BASE_LO, RW, 0, 32'hffffffc0, "CAND_BASE_LO"},
      '{RSY_QR_CAND_BASE_HI, RW, 0, 32'hff, "CAND_BASE_HI"},
      '{RSY_QR_CAND_SIZE, RW, 2, 32'h1f, "CAND_SIZE"},
      '{RSY_QR_CAND_HEAD, RW, 0, 32'hffffffff, "CAND_HEAD"},
      '{RSY_QR_CAND_TAIL, RO, 0, 0, "CAND_TAIL"},
      '{RSY_QR_QUOTA_SPECTRUM, RW, 0, 32'hffffff, "QUOTA_SPECTRUM"},
      '{RSY_QR_QUOTA_INTERVAL, RW, 0, 32'hffffff, "QUOTA_INTERVAL"},
      '{RSY_QR_IRQ_STATUS, W1C, 0, 0, "IRQ_STATUS"},
      '{RSY_QR_IRQ_ENABLE, RW, 0, 32'hf, "IRQ_ENABLE"},
      '{RSY_QR_JOBS, RO, 0, 0, "JOBS"},
      '{RSY_QR_BINS_LO, RO, 0, 0, "BINS_LO"},
      '{RSY_QR_BINS_HI, RO, 0, 0, "BINS_HI"},
      '{RSY_QR_RECORDS, RO, 0, 0, "RECORDS"},
      '{RSY_QR_DROP_SPECTRUM, RO, 0, 0, "DROP_SPECTRUM"},
      '{RSY_QR_DROP_INTERVAL, RO, 0, 0, "DROP_INTERVAL"},
      '{RSY_QR_READ_ERRORS, RO, 0, 0, "READ_ERRORS"},
      '{RSY_QR_WRITE_ERRORS, RO, 0, 0, "WRITE_ERRORS"}
  };

  // reset values
  foreach (globals[r]) host.apb.read_expect(globals[r].offset, globals[r].reset, globals[r].name);
  for (int q = 0; q < RSY_QUEUES; q++)
    foreach (per_queue[r])
      host.apb.read_expect(queue_register(q, per_queue[r].offset), per_queue[r].reset, $sformatf(
                           "queue %0d %0s reset", q, per_queue[r].name));

  progress("access types");
  foreach (globals[r]) begin
    bit [15:0] address = globals[r].offset;
    if (globals[r].access == RO) begin
      expect_error(1, address, 32'hffffffff, {"write to ", globals[r].name});
      host.apb.read_expect(address, globals[r].reset, {globals[r].name, " after refused write"});
    end else begin
      host.apb.write_ok(address, 32'hffffffff);
      host.apb.read_expect(address, globals[r].mask, globals[r].name);
      host.apb.write_ok(address, 32'h5a5a5a5a);
      host.apb.read_expect(address, 32'h5a5a5a5a & globals[r].mask, globals[r].name);
      host.apb.write_ok(address, globals[r].reset);
    end
  end
  for (int q = 0; q < RSY_QUEUES; q++) begin
    foreach (per_queue[r]) begin
      bit [15:0] address = queue_register(q, per_queue[r].offset);
      string name = $sformatf("queue %0d %0s", q, per_queue[r].name);
      case (per_queue[r].access)
        RO: begin
          expect_error(1, address, 32'hffffffff, {"write to ", name});
          host.apb.read_expect(address, per_queue[r].reset, {name, " after refused write"});
        end
        W1C: begin
          host.apb.write_ok(address, 32'hffffffff);
          host.apb.read_expect(address, 0, name);
        end
        CTRL: begin
          host.apb.write_ok(address, 32'h2);
          host.apb.read_expect(address, 32'h2, name);
          host.apb.write_ok(address, 32'h0);
          host.apb.read_expect(address, 32'h0, name);
        end
        default: begin
          if (per_queue[r].offset == RSY_QR_DESC_SIZE) begin
            host.apb.write_ok(address, 15);
            host.apb.read_expect(address, 15, name);
            host.apb.write_ok(address, 1);
            host.apb.read_expect(address, 1, name);
          end else if (per_queue[r].offset == RSY_QR_CAND_SIZE) begin
            host.apb.write_ok(address, 24);
            host.apb.read_expect(address, 24, name);
            host.apb.write_ok(address, 2);
            host.apb.read_expect(address, 2, name);
          end else begin
            host.apb.write_ok(address, 32'hffffffff);
            host.apb.read_expect(address, per_queue[r].mask, name);
            host.apb.write_ok(address, 32'ha5a5a5a5);
            host.apb.read_expect(address, 32'ha5a5a5a5 & per_queue[r].mask, name);
            host.apb.write_ok(address, per_queue[r].reset);
          end
        end
      endcase
    end
  end

  progress("ring sizes out of range");
  for (int q = 0; q < RSY_QUEUES; q++) begin
    int unsigned bad_desc[3] = '{0, 16, 32'hffffffff};
    int unsigned bad_cand[4] = '{0, 1, 25, 31};
    foreach (bad_desc[i])
    expect_error(1, queue_register(q, RSY_QR_DESC_SIZE), bad_desc[i], "DESC_SIZE out of range");
    foreach (bad_cand[i])
    expect_error(1, queue_register(q, RSY_QR_CAND_SIZE), bad_cand[i], "CAND_SIZE out of range");
    host.apb.read_expect(queue_register(q, RSY_QR_DESC_SIZE), 1, "DESC_SIZE after refused write");
    host.apb.read_expect(queue_register(q, RSY_QR_CAND_SIZE), 2, "CAND_SIZE after refused write");
  end

  progress("unmapped addresses");
  for (bit [15:0] address = 16'h0038; address < 16'h0100; address += 4) begin
    expect_error(0, address, 0, "read of unmapped global");
    expect_error(1, address, 32'hffffffff, "write of unmapped global");
  end
  for (int q = 0; q < RSY_QUEUES; q++)
    for (bit [6:0] offset = 7'h64; offset != 7'h00 && offset <= 7'h7c; offset += 4)
      expect_error(0, queue_register(q, offset), 0, "read of unmapped queue register");
  for (int q = RSY_QUEUES; q < 8; q++) begin
    expect_error(0, queue_register(q, RSY_QR_CTRL), 0, "read of a queue the build lacks");
    expect_error(1, queue_register(q, RSY_QR_QUANTUM), 1, "write of a queue the build lacks");
  end
  expect_error(0, 16'h0500, 0, "read past the queue blocks");
  expect_error(0, 16'hfffc, 0, "read at the top of the map");

  // address bits 1:0 ignored, strobes and protection ignored
  host.apb.read_expect(16'h0003, {24'h525359, RSY_BUILD_ID}, "ID at byte address 3");
  host.apb.write_strobes = 4'h0;
  host.apb.protection = 3'b111;
  host.apb.write_ok(queue_register(0, RSY_QR_QUANTUM) | 16'h2, 32'h00abcdef);
  host.apb.write_strobes = 4'hf;
  host.apb.protection = 3'b000;
  host.apb.read_expect(queue_register(0, RSY_QR_QUANTUM), 32'h00abcdef, "QUANTUM with no strobes");
  host.apb.write_ok(queue_register(0, RSY_QR_QUANTUM), RSY_QUANTUM_RESET);

  progress("abort and drain on an idle queue");
  host.apb.write_ok(queue_register(1, RSY_QR_IRQ_ENABLE), 32'hc);
  host.apb.write_ok(queue_register(1, RSY_QR_CTRL), 32'h4);
  host.apb.read_expect(queue_register(1, RSY_QR_CTRL), 32'h0, "QCTRL after abort");
  repeat (10) @(posedge clk);
  host.apb.read_ok(queue_register(1, RSY_QR_STATUS), data);
  require(data[RSY_QS_ABORT_DONE] && data[RSY_QS_IDLE], $sformatf(
          "QSTATUS 0x%0h after abort of an idle queue", data));
  host.apb.read_ok(queue_register(1, RSY_QR_IRQ_STATUS), data);
  require(data[RSY_QI_ABORT_DONE], $sformatf("IRQ_STATUS 0x%0h after abort", data));
  require(irq[1] === 1'b1, "irq[1] low with ABORT_DONE enabled");
  host.apb.read_expect(RSY_REG_IRQ_SUMMARY, 32'h2, "IRQ_SUMMARY with queue 1 raised");
  host.apb.write_ok(queue_register(1, RSY_QR_IRQ_STATUS), 32'h8);
  repeat (2) @(posedge clk);
  require(irq[1] === 1'b0, "irq[1] high after clearing ABORT_DONE");
  host.apb.write_ok(queue_register(1, RSY_QR_CTRL), 32'h2);
  repeat (10) @(posedge clk);
  host.apb.read_ok(queue_register(1, RSY_QR_STATUS), data);
  require(data[RSY_QS_DRAINED], $sformatf("QSTATUS 0x%0h with DRAIN on an idle queue", data));
  host.apb.read_ok(queue_register(1, RSY_QR_IRQ_STATUS), data);
  require(data[RSY_QI_DRAINED], $sformatf("IRQ_STATUS 0x%0h after drain", data));
  host.apb.write_ok(queue_register(1, RSY_QR_CTRL), 32'h0);
  host.apb.write_ok(queue_register(1, RSY_QR_IRQ_STATUS), 32'hf);
  host.apb.write_ok(queue_register(1, RSY_QR_IRQ_ENABLE), 32'h0);

  // accepted ring writes clear the pointers
  host.apb.write_ok(queue_register(2 % RSY_QUEUES, RSY_QR_DESC_TAIL), 5);
  host.apb.write_ok(queue_register(2 % RSY_QUEUES, RSY_QR_DESC_BASE_HI), 1);
  host.apb.read_expect(queue_register(2 % RSY_QUEUES, RSY_QR_DESC_TAIL), 0,
                       "DESC_TAIL after DESC write");
  host.apb.write_ok(queue_register(2 % RSY_QUEUES, RSY_QR_CAND_HEAD), 7);
  host.apb.write_ok(queue_register(2 % RSY_QUEUES, RSY_QR_CAND_SIZE), 3);
  host.apb.read_expect(queue_register(2 % RSY_QUEUES, RSY_QR_CAND_HEAD), 0,
                       "CAND_HEAD after CAND write");

  progress("a job, then ring writes refused while the queue is not idle");
  start_queue(0, 6, 64);
  noisy_pulsar(4 * BINS_PER_BEAT, power);
  flat_thresholds(24'hffffff, thresh);
  job = host.new_job(0, host.new_spectrum(power), 1, thresh);
  job.check_charge = 1;
  host.post(job);
  run_jobs();
  host.apb.read_ok(queue_register(0, RSY_QR_STATUS), data);
  require(!data[RSY_QS_IDLE], $sformatf("QSTATUS 0x%0h shows an enabled queue idle", data));
  foreach (per_queue[r]) begin
    if (per_queue[r].offset inside {RSY_QR_DESC_BASE_LO, RSY_QR_DESC_BASE_HI, RSY_QR_DESC_SIZE,
        RSY_QR_CAND_BASE_LO, RSY_QR_CAND_BASE_HI, RSY_QR_CAND_SIZE}) begin
      bit [15:0] address = queue_register(0, per_queue[r].offset);
      bit [31:0] original;
      host.apb.read_ok(address, original);
      expect_error(1, address, original ^ 32'h40, {per_queue[r].name, " written while enabled"});
      host.apb.read_expect(address, original, {per_queue[r].name, " after refused write"});
    end
  end
  host.apb.read_expect(queue_register(0, RSY_QR_DESC_HEAD), 1, "DESC_HEAD kept");

  // coherent 64-bit counters
  host.apb.read_ok(RSY_REG_BUSY_LO, data);
  require(data != 0, "BUSY counted nothing over a job");
  host.apb.read_expect(RSY_REG_BUSY_HI, 0, "BUSY_HI");
  check_read_counters();
  closing_checks();
endtask

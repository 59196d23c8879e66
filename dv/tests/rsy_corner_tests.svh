// abort at dispatch, counter carry, charge, interval quota and APB reset hold tests, included
// by rsy_queue_tests.svh

// credit stalls of each job at the issue stage, which takes jobs in dispatch order

typedef struct {
  int unsigned queue;
  bit [31:0] tag;
  int unsigned stalls;
} issue_job_t;

issue_job_t issue_order[$];

// The scheduler's charge proofs take the charge as coming at most once per job and only for a
// valid slot, a charge in a slot's dispatch cycle belonging to the job dispatched.
bit [1:0] slot_charged = '0;

always @(posedge clk) begin
  if (in_reset) begin
    slot_charged <= '0;
  end else begin
    for (int slot = 0; slot < 2; slot++) begin
      automatic bit charged = u_dut.lkp_charge_valid === 1'b1 && u_dut.lkp_charge_slot == slot;
      if (charged && (u_dut.sched_slot_valid[slot] !== 1'b1
                      || (slot_charged[slot] && !(u_dut.sched_disp_valid === 1'b1
                                                  && u_dut.sched_disp_slot == slot))))
        fail($sformatf("charge for slot %0d, which is empty or was charged since its dispatch",
                       slot));
      if (u_dut.sched_disp_valid === 1'b1 && u_dut.sched_disp_slot == slot) slot_charged[slot] <= charged;
      else if (charged) slot_charged[slot] <= 1'b1;
    end
  end
end

always @(posedge clk) begin
  if (host == null) begin
  end else if (in_reset) begin
    issue_order.delete();
    host.issue_stalls.delete();
    host.credit_stalls = 0;
  end else begin
    host.stalls_observed = 1;
    if (u_dut.sched_disp_valid === 1'b1) begin
      issue_job_t entry;
      entry.queue = u_dut.sched_disp_queue;
      entry.tag = u_dut.sched_slot_tag[u_dut.sched_disp_slot*RSY_JTAG_W+:RSY_JTAG_W];
      entry.stalls = 0;
      issue_order.push_back(entry);
    end
    if (u_dut.lkp_count_stall_credit === 1'b1) begin
      host.credit_stalls++;
      if (issue_order.size() > 0) issue_order[0].stalls++;
      else fail("credit stall counted with no job at the issue stage");
    end
    // the job leaves the issue stage with its charge report. The lookup's last item follows
    // a few cycles later, when the next job's first bin may already be held back.
    if (u_dut.lkp_charge_valid === 1'b1) begin
      if (issue_order.size() == 0) begin
        fail("last item issued with no job dispatched");
      end else begin
        host.issue_stalls[{32'(issue_order[0].queue), issue_order[0].tag}] = issue_order[0].stalls;
        void'(issue_order.pop_front());
      end
    end
  end
end

// abort swept across the dispatch cycle

localparam int unsigned SWEEP_REACH = 30;

typedef struct {
  longint unsigned desc_read;
  longint unsigned desc_return;
  longint unsigned dispatch;
} sweep_times_t;

bit watch_abort = 0;
int unsigned watched_queue = 0;
longint unsigned abort_pulse = 0;

// the cycle in which the register bank hands the abort to the scheduler, as the scheduler
// checker sees it
always @(posedge clk) begin
  if (watch_abort && !in_reset && abort_pulse == 0
      && u_dut.cand_q_abort[watched_queue] === 1'b1)
    abort_pulse = cycles;
end

longint unsigned trial_origin;
longint unsigned trial_memory_state;
longint unsigned trial_next_address;
longint unsigned dispatch_hold_cycles[$];

// every trial starts from reset with the memory model's random state and the host's
// addresses of the first trial, so the run up to the abort replays the calibration
task automatic start_trial();
  // away from the clock edge, so the memory model does not see reset and ready in one step
  @(negedge clk);
  u_hbm.random.state = trial_memory_state;
  reset_block(10);
  host.forget_queues();
  host.next_address = trial_next_address;
  u_hbm.clear_log();
  u_hbm.spectrum_bursts = 0;
  u_hbm.r_beats = 0;
  clear_monitors();
  clear_expectations();
  abort_pulse = 0;
  trial_origin = cycles;
endtask

function automatic longint trial_time(longint unsigned when);
  return longint'(when) - longint'(trial_origin);
endfunction

task automatic post_trial_jobs(int unsigned queue, output rsy_job first, output rsy_job second);
  host.setup_queue(queue, 4, 12, 4096, 1024);
  first = make_job(queue, 16 * BINS_PER_BEAT, ORDINARY);
  second = make_job(queue, 16 * BINS_PER_BEAT, ORDINARY);
  host.post(first);
  host.post(second);
  host.enable(queue);
endtask

task automatic close_trial(string what);
  queue_final_checks();
  check_spectrum_reads();
  check_read_counters();
  if (error_count > 0) $display("%0s: first errors in %0s", test_name, what);
endtask

// returns the abort's offset from the calibrated dispatch, in cycles
task automatic abort_trial(int unsigned queue, sweep_times_t calibration, longint write_at,
                           output longint offset);
  rsy_job first;
  rsy_job second;
  longint unsigned abort_cycle;
  bit [31:0] value;
  int unsigned before_abort;
  int unsigned reads_before;
  longint unsigned expected_slot;
  string what;

  start_trial();
  watched_queue = queue;
  watch_abort = 1;
  post_trial_jobs(queue, first, second);
  while (trial_time(cycles) < write_at) @(posedge clk);
  abort_queue(queue, abort_cycle);
  while (abort_pulse == 0 && cycles < abort_cycle + 64) @(posedge clk);
  watch_abort = 0;
  if (abort_pulse == 0) begin
    fail($sformatf("%0s: no abort reached the scheduler after the QCTRL write", test_name));
    offset = -1000;
    return;
  end
  offset = trial_time(abort_pulse) - longint'(calibration.dispatch);
  what = $sformatf("abort at dispatch %0s %0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);

  // the run up to the abort is the calibration's
  require(desc_read_cycles[queue].size() > 0
          && trial_time(desc_read_cycles[queue][0]) == longint'(calibration.desc_read),
          $sformatf("%0s: descriptor read not at the calibrated cycle %0d", what,
                    calibration.desc_read));
  if (longint'(calibration.desc_return) < trial_time(abort_pulse))
    require(desc_returns[queue].size() > 0
            && trial_time(desc_returns[queue][0]) == longint'(calibration.desc_return),
            $sformatf("%0s: descriptor return not at the calibrated cycle %0d", what,
                      calibration.desc_return));

  wait_status(queue, RSY_QS_ABORT_DONE, 1, 20000, what);

  // the abort wins over a dispatch in its own cycle and stops later ones
  before_abort = 0;
  foreach (dispatches[i]) begin
    if (dispatches[i].queue != queue) continue;
    if (dispatches[i].cycle >= abort_pulse)
      fail($sformatf("%0s: queue %0d dispatched at trial cycle %0d, its abort reached the scheduler at %0d",
                     what, queue, trial_time(dispatches[i].cycle), trial_time(abort_pulse)));
    else if (trial_time(dispatches[i].cycle) != longint'(calibration.dispatch))
      fail($sformatf("%0s: dispatch at trial cycle %0d, calibrated at %0d", what,
                     trial_time(dispatches[i].cycle), calibration.dispatch));
    else before_abort++;
  end
  require(before_abort == (offset > 0),
          $sformatf("%0s: %0d dispatches before the abort", what, before_abort));
  void'(mark_aborted(queue, 0, abort_pulse));

  // abort done, its interrupt, and the job in the slot accounted for
  read_status(queue, value);
  require(!value[RSY_QS_BUSY], $sformatf("%0s: QSTATUS 0x%0h at abort done", what, value));
  host.apb.read_ok(queue_register(queue, RSY_QR_IRQ_STATUS), value);
  require(value[RSY_QI_ABORT_DONE], $sformatf("%0s: IRQ_STATUS 0x%0h at abort done", what, value));
  host.apb.write_ok(queue_register(queue, RSY_QR_IRQ_STATUS), value);
  host.apb.read_expect(queue_register(queue, RSY_QR_DESC_HEAD), before_abort,
                       {what, ": DESC_HEAD at abort done"});
  require(completion_writes[queue].size() == before_abort,
          $sformatf("%0s: %0d completion writes at abort done", what,
                    completion_writes[queue].size()));

  // re-enable clears abort done, and fetch resumes at the oldest undispatched descriptor
  reads_before = desc_reads[queue].size();
  reenable(queue);
  read_status(queue, value);
  require(!value[RSY_QS_ABORT_DONE], $sformatf("%0s: QSTATUS 0x%0h after re-enable", what, value));
  serve_until_done();
  expected_slot = host.queues[queue].desc_base + RSY_DESC_BYTES * before_abort;
  require(desc_reads[queue].size() > reads_before && desc_reads[queue][reads_before] == expected_slot,
          $sformatf("%0s: first descriptor read after re-enable not at slot %0d", what,
                    before_abort));
  require(dispatch_count(queue) == 2,
          $sformatf("%0s: %0d dispatches for two descriptors", what, dispatch_count(queue)));
  require(first.done && second.done
          && (first.completion[RSY_CW_STATUS] & 7) == (offset > 0 ? RSY_ST_ABORTED : RSY_ST_OK)
          && (second.completion[RSY_CW_STATUS] & 7) == RSY_ST_OK,
          $sformatf("%0s: jobs ended with status %0d and %0d", what,
                    first.completion[RSY_CW_STATUS] & 7, second.completion[RSY_CW_STATUS] & 7));
  close_trial(what);
endtask

task automatic test_abort_at_dispatch();
  localparam int unsigned Q = 1;
  sweep_times_t calibration;
  rsy_job first;
  rsy_job second;
  bit [31:0] value;
  longint offset;
  longint latency;
  int unsigned seen[longint];
  int unsigned collisions = 0;
  begin_queue_test(4000000);
  log_hits = 1;

  // the spectrum is made once, so that every trial allocates the same addresses
  void'(make_job(Q, 16 * BINS_PER_BEAT, ORDINARY));
  trial_memory_state = u_hbm.random.state;
  trial_next_address = host.next_address;

  // calibration: the same run without an abort
  start_trial();
  post_trial_jobs(Q, first, second);
  while (dispatch_count(Q) == 0) @(posedge clk);
  calibration.dispatch = trial_time(dispatches[0].cycle);
  calibration.desc_read = trial_time(desc_read_cycles[Q][0]);
  calibration.desc_return = trial_time(desc_returns[Q][0]);
  serve_until_done();
  require(first.done && second.done && first.completion[RSY_CW_STATUS] == 32'h8000_0000
          && second.completion[RSY_CW_STATUS] == 32'h8000_0000, "calibration run not clean");
  close_trial("calibration");
  $display("%0s: calibration read the descriptor at %0d, it returned at %0d, dispatch at %0d",
           test_name, calibration.desc_read, calibration.desc_return, calibration.dispatch);
  require(calibration.dispatch > 2 * SWEEP_REACH, "dispatch too early for the sweep");

  // one trial finds the write's latency, then the sweep steps the abort by one cycle
  abort_trial(Q, calibration, longint'(calibration.dispatch), offset);
  latency = offset;
  seen[offset]++;
  for (longint step = -longint'(SWEEP_REACH); step <= longint'(SWEEP_REACH); step++) begin
    if (step == latency) continue;
    abort_trial(Q, calibration, longint'(calibration.dispatch) + step - latency, offset);
    if (offset != step)
      fail($sformatf("abort reached the scheduler %0d cycles from the dispatch, %0d intended",
                     offset, step));
    seen[offset]++;
  end

  for (longint step = -longint'(SWEEP_REACH); step <= longint'(SWEEP_REACH); step++)
    require(seen.exists(step), $sformatf("no trial with the abort %0d cycles from the dispatch", step));
  if (seen.exists(0)) collisions = seen[0];
  require(collisions > 0, "no abort reached the scheduler in the cycle of its queue's dispatch");
  $display("%0s: %0d trials, QCTRL write to abort %0d cycles, %0d in the dispatch cycle",
           test_name, seen.size(), latency, collisions);
  log_hits = 0;
endtask

// the sparse flooding case with the flooder's interval quota at its share of the drain rate
task automatic test_isolation_interval();
  localparam int unsigned FLOODER = 0;
  int unsigned nbins = 1024;
  longint unsigned window = 96 * nbins;
  int unsigned interval;
  int unsigned quota;
  real base[QUEUES];
  real loaded[QUEUES];
  real worst;
  begin_queue_test(3000000);

  // Equal quanta give the flooder half of one beat of records per cycle. By default the
  // interval is as long as lets one interval's quota fit in the candidate FIFO as whole
  // flooding bins, so that no burst within an interval outlasts the FIFO.
  interval = plusarg_int("ISOLATION_INTERVAL", 2 * RSY_CFIFO_DEPTH * LEVELS / RSY_REC_PER_BEAT);
  quota = interval * RSY_REC_PER_BEAT / 2;
  host.setup_queue(FLOODER, 7, 15, nbins, nbins * LEVELS);
  host.apb.write_ok(queue_register(FLOODER, RSY_QR_QUOTA_INTERVAL), quota);
  host.apb.write_ok(RSY_REG_INTERVAL, interval);
  interval_mode[FLOODER] = 1;
  $display("%0s: interval %0d cycles, queue %0d quota %0d records per interval", test_name,
           interval, FLOODER, quota);

  isolation_rates(0, FLOODER, 8'h3, 1, nbins, 106, window, base);
  isolation_rates(1, FLOODER, 8'h3, 1, nbins, 106, window, loaded);
  require(expect_drop_interval[FLOODER] > 0, "the interval quota dropped no record of the flood");
  $display("%0s: %0d records of queue %0d dropped by the interval quota", test_name,
           expect_drop_interval[FLOODER], FLOODER);
  host.apb.write_ok(RSY_REG_INTERVAL, 0);
  queue_closing();
  worst = isolation_cut(base, loaded, 8'h3, FLOODER);
  $display("ISOLATION %0s %0.2f", build_name, worst);
endtask

// 64-bit counters across a carry. The register bank's counter halves are reached only
// through the macro and the two functions below.

`define RSY_COUNTER(name) u_dut.u_cand.u_regs.name

localparam int unsigned CARRY_QUEUE = 1;

typedef enum int {
  COUNTER_BUSY,
  COUNTER_READ_BEATS,
  COUNTER_BINS
} counter_t;

function automatic void counter_preset_low(counter_t which, bit [31:0] low);
  case (which)
    COUNTER_BUSY: `RSY_COUNTER(u_busy.low_q) = low;
    COUNTER_READ_BEATS: `RSY_COUNTER(u_read_beats.low_q) = low;
    default: `RSY_COUNTER(u_queue.g_queue[CARRY_QUEUE].u_bins.low_q) = low;
  endcase
endfunction

function automatic bit [31:0] counter_high(counter_t which);
  case (which)
    COUNTER_BUSY: return `RSY_COUNTER(u_busy.high_q);
    COUNTER_READ_BEATS: return `RSY_COUNTER(u_read_beats.high_q);
    default: return `RSY_COUNTER(u_queue.g_queue[CARRY_QUEUE].u_bins.high_q);
  endcase
endfunction

task automatic read_counter(bit [15:0] low_address, output longint unsigned value);
  bit [31:0] low;
  bit [31:0] high;
  host.apb.read_ok(low_address, low);
  host.apb.read_ok(low_address + 4, high);
  value = {high, low};
endtask

task automatic test_counter_carry();
  localparam int unsigned TRIALS = 12;
  longint unsigned preset_bins;
  longint unsigned preset_beats;
  int unsigned straddled = 0;
  begin_queue_test(1500000);
  host.setup_queue(CARRY_QUEUE, 6, 14, 4096, 4096);

  // BINS and READ_BEATS carry while jobs run, then read LO before HI at the end
  @(negedge clk);
  preset_bins = 64'h0_ffff_ffff - 3 * BINS_PER_BEAT;
  preset_beats = 64'h0_ffff_ffff - 5;
  counter_preset_low(COUNTER_BINS, preset_bins[31:0]);
  counter_preset_low(COUNTER_READ_BEATS, preset_beats[31:0]);
  host.queues[CARRY_QUEUE].bin_count = preset_bins;
  u_hbm.r_beats = preset_beats;
  host.enable(CARRY_QUEUE);
  for (int j = 0; j < 3; j++) host.post(make_job(CARRY_QUEUE, 16 * BINS_PER_BEAT, ORDINARY));
  serve_until_done();
  require(host.queues[CARRY_QUEUE].bin_count[63:32] == 1 && u_hbm.r_beats[63:32] == 1,
          "the jobs did not carry BINS and READ_BEATS into the high half");

  // BUSY counts every cycle of a long job, and each trial moves its carry by one cycle
  // against a LO read followed by a HI read
  host.post(make_job(CARRY_QUEUE, 256 * BINS_PER_BEAT, QUIET));
  while (dispatch_count(CARRY_QUEUE) < 4) @(posedge clk);
  repeat (20) @(posedge clk);
  for (int unsigned trial = 0; trial < TRIALS; trial++) begin
    longint unsigned start;
    longint unsigned preset_cycle;
    longint unsigned value;
    bit [31:0] high_after;
    @(negedge clk);
    start = {counter_high(COUNTER_BUSY), 32'hffff_ffff - trial};
    counter_preset_low(COUNTER_BUSY, start[31:0]);
    preset_cycle = cycles;
    read_counter(RSY_REG_BUSY_LO, value);
    high_after = counter_high(COUNTER_BUSY);
    if (value < start || value > start + (cycles - preset_cycle) + 1)
      fail($sformatf("BUSY read as 0x%016h across a carry, the counter ran from 0x%016h for %0d cycles",
                     value, start, cycles - preset_cycle));
    if (value[63:32] == start[63:32] && high_after != start[63:32]) straddled++;
    require(u_dut.sched_slot_valid !== 2'b00, "no job held a slot while BUSY was read");
  end
  require(straddled > 0, "no LO read came before the carry with its HI read after it");
  $display("%0s: %0d of %0d BUSY reads had the carry between the LO and the HI read", test_name,
           straddled, TRIALS);
  serve_until_done();
  queue_closing();
endtask

// each job runs alone, so the stall counters read through APB belong to it
task automatic test_charge_bound();
  localparam int unsigned Q = 0;
  int unsigned nbins = 64 * BINS_PER_BEAT;
  job_kind_t kinds[$] = '{FLOOD, ORDINARY, FLOOD, QUIET, RAMP, FLOOD, FLOOD};
  int unsigned quotas[$] = '{0, 0, 0, 0, 0, 1500, 0};
  int unsigned ready[$] = '{80, 80, 100, 80, 80, 80, 30};
  int unsigned bounded = 0;
  begin_queue_test(2000000);
  host.setup_queue(Q, 5, 16, 4096, nbins * LEVELS);
  host.enable(Q);
  foreach (kinds[k]) begin
    longint unsigned credit_before;
    longint unsigned lane_before;
    longint unsigned credit_after;
    longint unsigned lane_after;
    longint bound;
    int unsigned charge;
    int unsigned records;
    rsy_job job;
    host.set_quota(Q, quotas[k] != 0 ? quotas[k] : nbins * LEVELS);
    u_hbm.w_ready_percent = ready[k];
    read_counter(RSY_REG_STALL_CREDIT_LO, credit_before);
    read_counter(RSY_REG_STALL_LANE_LO, lane_before);
    job = make_job(Q, nbins, kinds[k], 1);
    host.post(job);
    serve_until_done();
    read_counter(RSY_REG_STALL_CREDIT_LO, credit_after);
    read_counter(RSY_REG_STALL_LANE_LO, lane_after);

    charge = job.completion[RSY_CW_CHARGE];
    records = job.completion[RSY_CW_RECORDS];
    bound = longint'(records) - longint'(RSY_CFIFO_DEPTH * LEVELS);
    bound = (bound + longint'(RSY_REC_PER_BEAT) - 1) / longint'(RSY_REC_PER_BEAT) - longint'(nbins);
    $display("%0s: job %0d, %0d records, W ready %0d%%, charge %0d, credit stalls %0d, lane stalls %0d, bound %0d",
             test_name, k, records, ready[k], charge, credit_after - credit_before,
             lane_after - lane_before, bound);
    require(charge == credit_after - credit_before,
            $sformatf("job %0d charged %0d cycles, STALL_CREDIT rose by %0d", k, charge,
                      credit_after - credit_before));
    if (bound > 0) begin
      bounded++;
      require(longint'(charge + (lane_after - lane_before)) >= bound,
              $sformatf("job %0d with %0d records stalled %0d cycles, at least %0d required", k,
                        records, charge + (lane_after - lane_before), bound));
    end
  end
  u_hbm.w_ready_percent = 80;
  require(bounded >= 3, $sformatf("only %0d jobs had a positive stall bound", bounded));
  queue_closing();
endtask

// APB accesses set up in reset or in the two cycles of the release window

localparam int unsigned HELD_READY = 2;

typedef struct {
  bit write;
  bit [15:0] address;
  bit [31:0] data;
  bit [31:0] expected;
  bit slverr;
  string name;
} held_access_t;

bit held_watch = 0;
bit held_in_reset;
longint unsigned held_release;
longint unsigned held_setup;
longint unsigned held_ready;
int unsigned held_reset_waits;
bit [31:0] held_prdata;
bit held_pslverr;

// samples at the edge are those of the cycle that the edge ends, numbered by cycles
always @(posedge clk) begin
  if (held_watch) begin
    if (in_reset) begin
      held_in_reset = 1;
      if (host_if.pready !== 1'b0) fail($sformatf("apb_pready high in reset in cycle %0d", cycles));
      if (host_if.psel === 1'b1 && host_if.penable === 1'b1) held_reset_waits++;
    end else if (held_in_reset && held_release == 0) begin
      held_release = cycles;
    end
    if (host_if.psel === 1'b1 && host_if.penable === 1'b0) held_setup = cycles;
    if (host_if.psel === 1'b1 && host_if.penable === 1'b1 && host_if.pready === 1'b1
        && held_ready == 0) begin
      held_ready   = cycles;
      held_prdata  = host_if.prdata;
      held_pslverr = host_if.pslverr;
    end
  end
end

// setup is the setup cycle relative to the release cycle R. rst_n falls in cycle R-10 and
// rises in cycle R-2, so an access set up in R-11 has only its access phase in reset.
task automatic held_access_trial(held_access_t access, int setup);
  localparam int unsigned RESET_CYCLES = 8;
  longint unsigned fall;
  longint unsigned rise;
  longint unsigned release_cycle;
  longint unsigned setup_cycle;
  longint unsigned expected_ready;
  int unsigned expected_waits;
  bit [31:0] rdata;
  bit slverr;
  bit done = 0;
  string what = $sformatf("%0s set up in R%0s%0d", access.name, setup < 0 ? "-" : "+",
                          setup < 0 ? -setup : setup);

  @(negedge clk);
  fall = cycles + 1;
  rise = fall + RESET_CYCLES;
  release_cycle = rise + 2;
  setup_cycle = longint'(release_cycle) + longint'(setup);
  held_in_reset = 0;
  held_release = 0;
  held_setup = 0;
  held_ready = 0;
  held_reset_waits = 0;
  held_watch = 1;

  forever begin
    if (cycles == fall) rst_n = 0;
    if (cycles == rise) rst_n = 1;
    if (cycles == setup_cycle) begin
      host.apb.expect_one_wait = setup >= 0;
      fork
        begin
          host.apb.access(access.write, access.address, access.data, rdata, slverr);
          done = 1;
        end
      join_none
    end
    if (cycles >= release_cycle) break;
    @(negedge clk);
  end
  for (int unsigned waited = 0; waited < 40 && !done; waited++) @(posedge clk);
  require(done, $sformatf("%0s: no PREADY within 40 cycles of the release", what));
  wait (done);
  @(negedge clk);
  held_watch = 0;
  host.apb.expect_one_wait = 1;

  // an access open at the release waits for the third cycle, as does one set up in R
  expected_ready = release_cycle + HELD_READY;
  expected_waits = setup < -1 ? -setup - 1 : 0;
  require(held_release == release_cycle, $sformatf(
          "%0s: synchronized reset released in cycle %0d, rst_n rose in cycle %0d", what,
          held_release, rise));
  require(held_setup == setup_cycle, $sformatf(
          "%0s: setup phase in cycle %0d, R is cycle %0d", what, held_setup, release_cycle));
  require(held_reset_waits == expected_waits, $sformatf(
          "%0s: %0d access cycles in reset, %0d expected", what, held_reset_waits, expected_waits));
  require(held_ready == expected_ready, $sformatf(
          "%0s: PREADY in cycle R%0s%0d, expected R+%0d", what,
          held_ready < release_cycle ? "-" : "+",
          held_ready < release_cycle ? release_cycle - held_ready : held_ready - release_cycle,
          HELD_READY));
  require(held_pslverr == slverr && (access.write || held_prdata == rdata),
          $sformatf("%0s: driver and monitor disagree on the PREADY cycle", what));
  require(slverr == access.slverr, $sformatf("%0s: PSLVERR %0b, expected %0b", what, slverr,
                                             access.slverr));
  if (!access.write || access.slverr)
    require(rdata == (access.slverr ? 32'h0 : access.expected), $sformatf(
            "%0s: PRDATA 0x%08h, expected 0x%08h", what, rdata,
            access.slverr ? 32'h0 : access.expected));

  // ordinary accesses see the value the held access read or wrote
  if (!access.slverr)
    host.apb.read_expect(access.address, access.expected, {what, ": read back"});
  if (access.write && access.address == RSY_REG_INTERVAL) begin
    host.apb.read_expect(queue_register(1, RSY_QR_QUANTUM), RSY_QUANTUM_RESET,
                         {what, ": queue 1 QUANTUM"});
  end else if (access.write) begin
    host.apb.read_expect(RSY_REG_INTERVAL, 0, {what, ": INTERVAL"});
    host.apb.read_expect(queue_register(0, RSY_QR_QUANTUM), RSY_QUANTUM_RESET,
                         {what, ": queue 0 QUANTUM"});
  end
endtask

task automatic test_apb_reset_hold();
  localparam int unsigned LAST_QUEUE = RSY_QUEUES - 1;
  bit [31:0] config_value = {
    8'(BEAT_BYTES), 3'b000, 5'(RSY_BIN_W), 4'(RSY_QUEUES), 4'(RSY_LEVELS), 8'(RSY_H)
  };
  int setups[$] = '{-11, -6, -3, -2, -1, 0};
  held_access_t accesses[$];
  int unsigned trial = 0;
  watchdog_limit = cycles + 20000;

  accesses = '{
      '{0, RSY_REG_CONFIG, 0, config_value, 0, "CONFIG read"},
      '{0, queue_register(1, RSY_QR_QUANTUM), 0, RSY_QUANTUM_RESET, 0, "queue 1 QUANTUM read"},
      '{0, queue_register(1, RSY_QR_STATUS), 0, 32'h2, 0, "queue 1 QSTATUS read"},
      '{0, queue_register(1, RSY_QR_DESC_SIZE), 0, 32'h1, 0, "queue 1 DESC_SIZE read"},
      '{0, 16'h0040, 0, 32'h0, 1, "unmapped read"},
      '{1, RSY_REG_INTERVAL, 0, 0, 0, "INTERVAL write"},
      '{1, queue_register(LAST_QUEUE, RSY_QR_QUANTUM), 0, 0, 0,
        $sformatf("queue %0d QUANTUM write", LAST_QUEUE)}
  };

  foreach (setups[s]) begin
    foreach (accesses[a]) begin
      held_access_t access = accesses[a];
      if (access.write && access.address == RSY_REG_INTERVAL) access.data = 32'hc3a5_0f00 + trial;
      else if (access.write) access.data = 32'h0031_4100 + trial;
      if (access.write) access.expected = access.address == RSY_REG_INTERVAL ?
          access.data : access.data & 32'h00ff_ffff;
      held_access_trial(access, setups[s]);
      trial++;
    end
  end

  require(u_hbm.reads.size() == 0 && u_hbm.write_address.size() == 0,
          "AXI request with no queue enabled");
  $display("%0s: %0d accesses set up from R-11 to R, PREADY expected in R+%0d", test_name, trial,
           HELD_READY);
endtask

task automatic run_corner_test(string name, output bit found);
  found = 1;
  case (name)
    "abort_at_dispatch": test_abort_at_dispatch();
    "isolation_interval": test_isolation_interval();
    "counter_carry": test_counter_carry();
    "charge_bound": test_charge_bound();
    "apb_reset_hold": test_apb_reset_hold();
    default: found = 0;
  endcase
endtask

// multi-queue, quota, abort and error tests, included in the body of rsy_tb after rsy_tests.svh

localparam int unsigned QUEUES = RSY_QUEUES;
localparam int unsigned FAIRNESS_WINDOW = 64;
localparam real FAIRNESS_LIMIT = 0.02;
localparam real ISOLATION_LIMIT = 5.0;
localparam int unsigned SERVICE_POLL = 32;
// a completion whose write returned an error leaves the descriptor in its slot
localparam int unsigned STATUS_LOST = 7;
// the QCTRL write reaches the scheduler a few cycles after PREADY, so a dispatch that close
// to it may still happen and must then end ABORTED
localparam int unsigned ABORT_REACH = 3;
// a record that left the peak units up to this many cycles after an abort or a read error
// may still be accepted, because the cut takes that long to reach the quota filter
localparam int unsigned CUT_REACH = 4;

// dispatches, candidates and writes seen on the internal nets and the AXI port

typedef struct {
  longint unsigned cycle;
  int unsigned queue;
  int unsigned slot;
  int unsigned nbins;
  bit [31:0] tag;
} dispatch_t;

typedef struct {
  longint unsigned cycle;
  int unsigned slot;
  int unsigned queue;
  int unsigned bin;
  int unsigned level;
} hit_t;

dispatch_t dispatches[$];
hit_t hits[$];
bit log_hits = 0;
bit count_bins = 0;
longint unsigned queue_bins[QUEUES];
longint unsigned aw_count[QUEUES];
longint unsigned last_aw_cycle[QUEUES];
longint unsigned completion_writes[QUEUES][$];
longint unsigned desc_reads[QUEUES][$];
longint unsigned desc_read_cycles[QUEUES][$];
longint unsigned desc_returns[QUEUES][$];
longint unsigned fail_cycle[2];

always @(posedge clk) begin
  if (!in_reset) begin
    if (u_dut.sched_disp_valid === 1'b1) begin
      dispatch_t entry;
      entry.cycle = cycles;
      entry.queue = u_dut.sched_disp_queue;
      entry.slot = u_dut.sched_disp_slot;
      entry.nbins = u_dut.sched_slot_nbins[u_dut.sched_disp_slot*RSY_NBINS_W+:RSY_NBINS_W];
      entry.tag = u_dut.sched_slot_tag[u_dut.sched_disp_slot*RSY_JTAG_W+:RSY_JTAG_W];
      dispatches.push_back(entry);
    end

    if (log_hits && u_dut.peak_valid[0] === 1'b1 && u_dut.peak_nodata[0] === 1'b0) begin
      for (int level = 0; level < LEVELS; level++) begin
        if (u_dut.peak_hit[level] === 1'b1) begin
          hit_t hit;
          hit.cycle = cycles;
          hit.slot = u_dut.peak_slot[0];
          hit.queue = u_dut.sched_slot_queue[u_dut.peak_slot[0]*RSY_QW+:RSY_QW];
          hit.bin = u_dut.peak_bin[RSY_BIN_W-1:0];
          hit.level = level + 1;
          hits.push_back(hit);
        end
      end
    end

    if (count_bins && u_dut.hsum_valid === 1'b1 && u_dut.hsum_nodata === 1'b0)
      queue_bins[u_dut.sched_slot_queue[u_dut.hsum_slot*RSY_QW+:RSY_QW]]++;

    if (axi_awvalid === 1'b1 && axi_awready === 1'b1 && axi_awid < QUEUES) begin
      aw_count[axi_awid]++;
      last_aw_cycle[axi_awid] = cycles;
      if (host.queues[axi_awid].configured && axi_awaddr >= host.queues[axi_awid].desc_base
          && axi_awaddr < host.queues[axi_awid].desc_base
             + RSY_DESC_BYTES * (64'd1 << host.queues[axi_awid].desc_size_log2))
        completion_writes[axi_awid].push_back(axi_awaddr);
    end

    if (axi_arvalid === 1'b1 && axi_arready === 1'b1 && axi_arid >= RSY_DESC_ID_BASE
        && axi_arid < RSY_DESC_ID_BASE + QUEUES) begin
      desc_reads[axi_arid-RSY_DESC_ID_BASE].push_back(axi_araddr);
      desc_read_cycles[axi_arid-RSY_DESC_ID_BASE].push_back(cycles);
    end

    if (u_dut.rtn_desc_valid === 1'b1 && u_dut.rtn_desc_last === 1'b1)
      desc_returns[u_dut.rtn_desc_queue].push_back(cycles);

    for (int slot = 0; slot < 2; slot++)
      if (u_dut.rtn_fail_set[slot] === 1'b1 && fail_cycle[slot] == 0) fail_cycle[slot] = cycles;
  end
end

function automatic void clear_monitors();
  dispatches.delete();
  hits.delete();
  foreach (queue_bins[q]) begin
    queue_bins[q] = 0;
    aw_count[q] = 0;
    last_aw_cycle[q] = 0;
    completion_writes[q].delete();
    desc_reads[q].delete();
    desc_read_cycles[q].delete();
    desc_returns[q].delete();
  end
  fail_cycle[0] = 0;
  fail_cycle[1] = 0;
endfunction

function automatic int unsigned dispatch_count(int unsigned queue, int unsigned from = 0);
  int unsigned count = 0;
  for (int i = from; i < dispatches.size(); i++) if (dispatches[i].queue == queue) count++;
  return count;
endfunction

function automatic int unsigned hits_between(int unsigned slot, longint unsigned from,
                                             longint unsigned last);
  int unsigned count = 0;
  foreach (hits[i]) if (hits[i].slot == slot && hits[i].cycle >= from && hits[i].cycle <= last) count++;
  return count;
endfunction

// expected outcome of jobs that do not end OK or INVALID

int unsigned expected_status[int unsigned];
// records of a cut job must have left the peak units by a cycle: slot, dispatch and cut cycles
typedef struct {
  int unsigned slot;
  longint unsigned from;
  longint unsigned last;
} cut_t;
cut_t cut_points[int unsigned];
bit hold_doorbell[QUEUES];
bit served_apart[QUEUES];
bit interval_mode[QUEUES];
bit interval_flags[QUEUES][$];
bit spectrum_drop_flags[QUEUES][$];
int unsigned expect_read_errors[QUEUES];
int unsigned expect_write_errors[QUEUES];
longint unsigned expect_drop_interval[QUEUES];
bit [5:0] expect_halt[QUEUES];
bit jobs_slack[QUEUES];
int unsigned unwritten_records = 0;
rsy_job cut_jobs[$];
rsy_spectrum spectrum_cache[longint unsigned];

function automatic int unsigned job_key(rsy_job job);
  return (job.queue << 16) | job.pointer;
endfunction

function automatic void expect_outcome(rsy_job job, int unsigned status);
  expected_status[job_key(job)] = status;
endfunction

function automatic void clear_expectations();
  expected_status.delete();
  cut_points.delete();
  foreach (hold_doorbell[q]) begin
    hold_doorbell[q] = 0;
    served_apart[q] = 0;
    interval_mode[q] = 0;
    interval_flags[q].delete();
    spectrum_drop_flags[q].delete();
    expect_read_errors[q] = 0;
    expect_write_errors[q] = 0;
    expect_drop_interval[q] = 0;
    expect_halt[q] = 0;
    jobs_slack[q] = 0;
  end
  cut_jobs.delete();
  unwritten_records = 0;
endfunction

function automatic rsy_job find_pending(int unsigned queue, bit [31:0] tag);
  foreach (host.queues[queue].pending[i])
    if (host.queues[queue].pending[i].tag == tag) return host.queues[queue].pending[i];
  return null;
endfunction

// job builders

typedef enum int {
  QUIET,
  ORDINARY,
  FLOOD,
  RAMP
} job_kind_t;

function automatic rsy_spectrum shared_spectrum(int unsigned nbins, job_kind_t kind);
  longint unsigned key = (longint'(nbins) << 4) | kind;
  int unsigned power[];
  if (spectrum_cache.exists(key)) return spectrum_cache[key];
  case (kind)
    QUIET, ORDINARY: noisy_pulsar(nbins, power);
    FLOOD: begin
      noisy_pulsar(nbins, power);
      clamp_low(power, 1);
    end
    default: gen.ramp(nbins, power, 100, 65000 / nbins);
  endcase
  spectrum_cache[key] = host.new_spectrum(power);
  return spectrum_cache[key];
endfunction

function automatic rsy_job make_job(int unsigned queue, int unsigned nbins, job_kind_t kind,
                                    bit fresh = 0);
  int unsigned thresh[];
  int unsigned power[];
  rsy_spectrum spectrum;
  int unsigned window = 1;
  if (fresh) begin
    if (kind == RAMP) gen.ramp(nbins, power, 100, 65000 / nbins);
    else noisy_pulsar(nbins, power);
    if (kind == FLOOD) clamp_low(power, 1);
    spectrum = host.new_spectrum(power);
  end else begin
    spectrum = shared_spectrum(nbins, kind);
  end
  case (kind)
    QUIET: flat_thresholds(24'hffffff, thresh);
    ORDINARY: begin
      noise_thresholds(3, thresh);
      window = 4;
    end
    FLOOD: flat_thresholds(0, thresh);
    default: begin
      flat_thresholds(0, thresh);
      window = 3;
    end
  endcase
  return host.new_job(queue, spectrum, window, thresh);
endfunction

// host service with per-job outcomes

function automatic void check_cut_job(rsy_job job, longint unsigned slot, int unsigned status);
  rsy_queue_state state = host.queues[job.queue];
  int unsigned key = job_key(job);
  int unsigned words[16];
  int unsigned records;
  int unsigned drops;
  int unsigned issued;
  int unsigned limit;
  string what = $sformatf("queue %0d job %0d (tag 0x%08h)", job.queue, job.pointer, job.tag);

  foreach (words[i]) words[i] = host.memory.read32(slot + 4 * i);
  job.completion = words;
  if (words[RSY_CW_STATUS] != (32'h8000_0000 | status))
    fail($sformatf("%0s: completion word 0 is 0x%08h, expected status %0d", what,
                   words[RSY_CW_STATUS], status));
  if (words[RSY_CW_TAG] != job.tag)
    fail($sformatf("%0s: completion tag 0x%08h", what, words[RSY_CW_TAG]));
  if (words[RSY_CW_FIRST] != state.cand_tail)
    fail($sformatf("%0s: first record %0d, CAND_TAIL is %0d", what, words[RSY_CW_FIRST],
                   state.cand_tail));
  records = words[RSY_CW_RECORDS];
  drops = words[RSY_CW_DROP_SPECTRUM];
  issued = words[RSY_CW_BINS];
  limit = job.accepted.size();
  if (cut_points.exists(key)) begin
    int unsigned seen = hits_between(cut_points[key].slot, cut_points[key].from, cut_points[key].last);
    if (seen < limit) limit = seen;
  end

  if (status == RSY_ST_WRITE_ERROR) begin
    if (records != job.accepted.size() || drops != job.dropped || issued != job.nbins)
      fail($sformatf("%0s: %0d records, %0d drops, %0d bins, expected %0d, %0d, %0d", what,
                     records, drops, issued, job.accepted.size(), job.dropped, job.nbins));
  end else begin
    if (records > limit)
      fail($sformatf("%0s: %0d records after a cut, at most %0d allowed", what, records, limit));
    if (drops > job.dropped || (records < job.quota && drops != 0))
      fail($sformatf("%0s: %0d per-spectrum drops with %0d records (quota %0d)", what, drops,
                     records, job.quota));
    if (issued > job.nbins) fail($sformatf("%0s: %0d bins issued of %0d", what, issued, job.nbins));
  end
  if (words[RSY_CW_DROP_INTERVAL] != 0)
    fail($sformatf("%0s: %0d per-interval drops", what, words[RSY_CW_DROP_INTERVAL]));
  host.check_charge(job, status, words[RSY_CW_CHARGE]);
  for (int i = 8; i < 16; i++)
    if (words[i] != 0) fail($sformatf("%0s: completion word %0d is 0x%08h", what, i, words[i]));

  if (records > job.accepted.size()) records = job.accepted.size();
  for (int unsigned r = 0; r < records; r++) begin
    bit [31:0] index = state.cand_tail + r;
    longint unsigned address = state.cand_base
        + RSY_REC_BYTES * (index & ((64'd1 << state.cand_size_log2) - 1));
    int unsigned expected[4];
    bit match = 1;
    bit poison = 1;
    host.model.record_words(job.queue, job.beam, job.dm, job.accepted[r], expected);
    for (int w = 0; w < 4; w++) begin
      bit [31:0] seen = host.memory.read32(address + 4 * w);
      if (seen != expected[w]) match = 0;
      if (seen != POISON) poison = 0;
    end
    if (!match) begin
      if (status == RSY_ST_WRITE_ERROR && poison) unwritten_records++;
      else
        fail($sformatf("%0s: record %0d is not bin %0d level %0d of the model", what, r,
                       job.accepted[r].bin, job.accepted[r].level));
    end
    host.memory.fill(address, RSY_REC_BYTES, POISON);
    host.records_checked++;
  end

  state.cand_tail += words[RSY_CW_RECORDS];
  state.jobs++;
  state.records += words[RSY_CW_RECORDS];
  state.drop_spectrum += drops;
  state.bin_count += issued;
  job.done = 1;
  host.jobs_checked++;
  cut_jobs.push_back(job);
endfunction

// the completion write failed, so the slot still holds the descriptor and the records stand
function automatic void check_lost_completion(rsy_job job, longint unsigned slot);
  rsy_queue_state state = host.queues[job.queue];
  int unsigned words[16];
  model_records(job, state.cand_tail);
  host.model.descriptor_words(job.spectrum_address, job.nbins, job.window, job.beam, job.dm,
                              job.tag, job.thresh, words);
  for (int i = 0; i < 16; i++) begin
    bit [31:0] seen = host.memory.read32(slot + 4 * i);
    if (seen != words[i])
      fail($sformatf("queue %0d job %0d: slot word %0d is 0x%08h after a failed completion write, expected the descriptor's 0x%08h",
                     job.queue, job.pointer, i, seen, words[i]));
  end
  state.cand_tail += job.accepted.size();
  state.records += job.accepted.size();
  state.drop_spectrum += job.dropped;
  state.bin_count += job.nbins;
  job.done = 1;
  host.jobs_checked++;
endfunction

function automatic void model_records(rsy_job job, bit [31:0] first);
  rsy_queue_state state = host.queues[job.queue];
  for (int unsigned r = 0; r < job.accepted.size(); r++) begin
    bit [31:0] index = first + r;
    longint unsigned address = state.cand_base
        + RSY_REC_BYTES * (index & ((64'd1 << state.cand_size_log2) - 1));
    int unsigned expected[4];
    host.model.record_words(job.queue, job.beam, job.dm, job.accepted[r], expected);
    for (int w = 0; w < 4; w++) begin
      bit [31:0] seen = host.memory.read32(address + 4 * w);
      if (seen != expected[w]) begin
        fail($sformatf("queue %0d job %0d record %0d word %0d is 0x%08h, expected 0x%08h",
                       job.queue, job.pointer, r, w, seen, expected[w]));
        break;
      end
    end
    host.memory.fill(address, RSY_REC_BYTES, POISON);
    host.records_checked++;
  end
endfunction

// accepted records must be the model's candidates in order, and each drop is classed by the
// rule order of the quota filter
function automatic void check_interval_job(rsy_job job, longint unsigned slot);
  rsy_queue_state state = host.queues[job.queue];
  int unsigned words[16];
  int unsigned records;
  int unsigned matched = 0;
  int unsigned accepted = 0;
  int unsigned spectrum_drops = 0;
  int unsigned interval_drops = 0;
  string what = $sformatf("queue %0d job %0d (tag 0x%08h)", job.queue, job.pointer, job.tag);

  foreach (words[i]) words[i] = host.memory.read32(slot + 4 * i);
  if (words[RSY_CW_STATUS] != 32'h8000_0000 || words[RSY_CW_TAG] != job.tag
      || words[RSY_CW_FIRST] != state.cand_tail || words[RSY_CW_BINS] != job.nbins)
    fail($sformatf("%0s: completion words 0x%08h 0x%08h %0d %0d, expected OK, tag, %0d, %0d bins",
                   what, words[0], words[1], words[2], words[6], state.cand_tail, job.nbins));
  for (int i = 8; i < 16; i++)
    if (words[i] != 0) fail($sformatf("%0s: completion word %0d is 0x%08h", what, i, words[i]));
  records = words[RSY_CW_RECORDS];
  host.check_charge(job, RSY_ST_OK, words[RSY_CW_CHARGE]);

  foreach (job.candidates[c]) begin
    bit take = 0;
    if (matched < records) begin
      bit [31:0] index = state.cand_tail + matched;
      longint unsigned address = state.cand_base
          + RSY_REC_BYTES * (index & ((64'd1 << state.cand_size_log2) - 1));
      int unsigned expected[4];
      take = 1;
      host.model.record_words(job.queue, job.beam, job.dm, job.candidates[c], expected);
      for (int w = 0; w < 4; w++) if (host.memory.read32(address + 4 * w) != expected[w]) take = 0;
    end
    if (take) begin
      if (accepted >= job.quota)
        fail($sformatf("%0s: candidate %0d accepted past the spectrum quota", what, c));
      accepted++;
      matched++;
      interval_flags[job.queue].push_back(1);
      spectrum_drop_flags[job.queue].push_back(0);
    end else begin
      interval_flags[job.queue].push_back(0);
      if (accepted >= job.quota) begin
        spectrum_drops++;
        spectrum_drop_flags[job.queue].push_back(1);
      end else begin
        interval_drops++;
        spectrum_drop_flags[job.queue].push_back(0);
      end
    end
  end
  if (matched != records)
    fail($sformatf("%0s: only %0d of %0d records are the model's candidates in order", what,
                   matched, records));
  if (words[RSY_CW_DROP_SPECTRUM] != spectrum_drops || words[RSY_CW_DROP_INTERVAL] != interval_drops)
    fail($sformatf("%0s: drops %0d per spectrum and %0d per interval, the records imply %0d and %0d",
                   what, words[RSY_CW_DROP_SPECTRUM], words[RSY_CW_DROP_INTERVAL],
                   spectrum_drops, interval_drops));
  for (int unsigned r = 0; r < records; r++) begin
    bit [31:0] index = state.cand_tail + r;
    host.memory.fill(state.cand_base + RSY_REC_BYTES
                     * (index & ((64'd1 << state.cand_size_log2) - 1)), RSY_REC_BYTES, POISON);
  end
  host.records_checked += records;
  state.cand_tail += records;
  state.jobs++;
  state.records += records;
  state.drop_spectrum += spectrum_drops;
  expect_drop_interval[job.queue] += interval_drops;
  state.bin_count += job.nbins;
  job.done = 1;
  host.jobs_checked++;
endfunction

function automatic void settle(rsy_job job, longint unsigned slot);
  int unsigned key = job_key(job);
  int unsigned status = job.valid ? RSY_ST_OK : RSY_ST_INVALID;
  if (expected_status.exists(key)) begin
    status = expected_status[key];
    expected_status.delete(key);
  end
  if (status == STATUS_LOST) check_lost_completion(job, slot);
  else if (interval_mode[job.queue] && status == RSY_ST_OK) check_interval_job(job, slot);
  else if (status == RSY_ST_OK || status == RSY_ST_INVALID) host.check_completion(job, slot);
  else check_cut_job(job, slot, status);
endfunction

task automatic serve(int unsigned queue);
  rsy_queue_state state = host.queues[queue];
  bit [31:0] head;
  int unsigned advanced;
  if (!state.configured) return;
  host.apb.read_ok(queue_register(queue, RSY_QR_DESC_HEAD), head);
  advanced = 16'(head[15:0] - state.desc_head);
  if (advanced > state.pending.size()) begin
    fail($sformatf("queue %0d: DESC_HEAD moved from %0d to %0d with %0d jobs posted", queue,
                   state.desc_head, head[15:0], state.pending.size()));
    advanced = state.pending.size();
  end
  repeat (advanced) begin
    rsy_job job = state.pending.pop_front();
    longint unsigned slot = state.desc_base
        + RSY_DESC_BYTES * (state.desc_head % (1 << state.desc_size_log2));
    settle(job, slot);
    host.memory.fill_lines(slot, RSY_DESC_BYTES, POISON);
    host.completed.push_back(job);
    state.desc_head++;
  end
  if (advanced > 0 && !hold_doorbell[queue]) release_ring(queue);
endtask

task automatic release_ring(int unsigned queue);
  host.queues[queue].cand_head = host.queues[queue].cand_tail;
  host.apb.write_ok(queue_register(queue, RSY_QR_CAND_HEAD), host.queues[queue].cand_head);
endtask

task automatic serve_all();
  host.idle(SERVICE_POLL);
  foreach (host.queues[q]) if (host.queues[q].pending.size() > 0 && !served_apart[q]) serve(q);
endtask

// serve until the queues in the mask have nothing pending
task automatic serve_until_done(bit [7:0] mask = 8'hff);
  forever begin
    bit busy = 0;
    foreach (host.queues[q]) if (mask[q] && host.queues[q].pending.size() > 0) busy = 1;
    if (!busy) break;
    serve_all();
  end
endtask

task automatic read_status(int unsigned queue, output bit [31:0] status);
  host.apb.read_ok(queue_register(queue, RSY_QR_STATUS), status);
endtask

task automatic wait_status(int unsigned queue, int unsigned bit_index, bit value,
                           int unsigned limit, string what);
  bit [31:0] status;
  longint unsigned start = cycles;
  forever begin
    read_status(queue, status);
    if (status[bit_index] == value) break;
    if (cycles - start > limit) begin
      fail($sformatf("%0s, %0s: queue %0d QSTATUS 0x%0h, bit %0d not %0d after %0d cycles",
                     test_name, what, queue, status, bit_index, value, limit));
      break;
    end
    host.idle(8);
  end
endtask

// rebuild a queue's rings and keep its cumulative counters
task automatic move_rings(int unsigned queue, int unsigned desc_size_log2,
                          int unsigned cand_size_log2, int unsigned quantum, int unsigned quota);
  rsy_queue_state state = host.queues[queue];
  int unsigned jobs = state.jobs;
  int unsigned records = state.records;
  int unsigned drop_spectrum = state.drop_spectrum;
  longint unsigned bin_count = state.bin_count;
  host.setup_queue(queue, desc_size_log2, cand_size_log2, quantum, quota);
  state.jobs = jobs;
  state.records = records;
  state.drop_spectrum = drop_spectrum;
  state.bin_count = bin_count;
  foreach (expected_status[key]) if ((key >> 16) == queue) expected_status.delete(key);
endtask

// counters and rings at the end, with the errors each test expects
task automatic queue_final_checks();
  bit [31:0] value;
  foreach (host.queues[q]) begin
    rsy_queue_state state = host.queues[q];
    if (!state.configured) continue;
    if (state.pending.size() != 0)
      fail($sformatf("queue %0d: %0d jobs never completed", q, state.pending.size()));
    host.apb.read_expect(queue_register(q, RSY_QR_DESC_HEAD), state.desc_head, "DESC_HEAD");
    host.apb.read_expect(queue_register(q, RSY_QR_CAND_TAIL), state.cand_tail, "CAND_TAIL");
    host.apb.read_ok(queue_register(q, RSY_QR_JOBS), value);
    if (value != state.jobs && !(jobs_slack[q] && value == state.jobs + 1))
      fail($sformatf("queue %0d: JOBS %0d, expected %0d", q, value, state.jobs));
    host.apb.read_expect(queue_register(q, RSY_QR_RECORDS), state.records, "RECORDS");
    host.apb.read_expect(queue_register(q, RSY_QR_DROP_SPECTRUM), state.drop_spectrum,
                         "DROP_SPECTRUM");
    host.apb.read_expect(queue_register(q, RSY_QR_DROP_INTERVAL), expect_drop_interval[q],
                         "DROP_INTERVAL");
    host.apb.read_expect(queue_register(q, RSY_QR_BINS_LO), state.bin_count[31:0], "BINS_LO");
    host.apb.read_expect(queue_register(q, RSY_QR_BINS_HI), state.bin_count[63:32], "BINS_HI");
    host.apb.read_expect(queue_register(q, RSY_QR_READ_ERRORS), expect_read_errors[q],
                         "READ_ERRORS");
    host.apb.read_expect(queue_register(q, RSY_QR_WRITE_ERRORS), expect_write_errors[q],
                         "WRITE_ERRORS");
    read_status(q, value);
    if (value[RSY_QS_BUSY] || value[5:4] != expect_halt[q][5:4])
      fail($sformatf("queue %0d: QSTATUS 0x%0h at the end", q, value));
    for (longint unsigned a = 0; a < RSY_REC_BYTES * (64'd1 << state.cand_size_log2); a += 4) begin
      value = host.memory.read32(state.cand_base + a);
      if (value != POISON) begin
        fail($sformatf("queue %0d: candidate ring byte 0x%0h holds 0x%08h outside any record", q,
                       a, value));
        break;
      end
    end
  end
  host.check_stall_credit();
endtask

// spectrum reads: exact for jobs that ran to the end, a subset of the pattern for cut jobs
task automatic check_spectrum_reads();
  int unsigned expected[bit [47:0]];
  int unsigned allowed[bit [47:0]];
  foreach (host.completed[i]) begin
    rsy_job job = host.completed[i];
    bit cut = 0;
    foreach (cut_jobs[c]) if (cut_jobs[c] == job) cut = 1;
    if (!job.valid) continue;
    if (cut) host.expected_bursts(job, allowed);
    else host.expected_bursts(job, expected);
  end
  foreach (expected[key]) begin
    int unsigned seen = u_hbm.burst_log.exists(key) ? u_hbm.burst_log[key] : 0;
    int unsigned extra = allowed.exists(key) ? allowed[key] : 0;
    if (seen < expected[key] || seen > expected[key] + extra)
      fail($sformatf("spectrum burst 0x%0h of %0d beats read %0d times, expected %0d", key[47:8],
                     key[7:0], seen, expected[key]));
  end
  foreach (u_hbm.burst_log[key]) begin
    if (!expected.exists(key) && !(allowed.exists(key) && u_hbm.burst_log[key] <= allowed[key]))
      fail($sformatf("spectrum burst 0x%0h of %0d beats read %0d times outside every job's pattern",
                     key[47:8], key[7:0], u_hbm.burst_log[key]));
  end
endtask

task automatic queue_closing();
  queue_final_checks();
  check_spectrum_reads();
  check_read_counters();
  require(host.jobs_checked > 0, "no job was checked");
  $display("%0s: %0d jobs and %0d records checked in %0d cycles", test_name, host.jobs_checked,
           host.records_checked, cycles);
endtask

function automatic void begin_queue_test(longint unsigned budget);
  watchdog_limit = cycles + budget;
  clear_monitors();
  clear_expectations();
endfunction

// shares and the wait bound over the dispatch log

function automatic real dispatch_shares(int unsigned first, int unsigned quantum[QUEUES],
                                        bit [7:0] mask, string label);
  longint unsigned issued[QUEUES];
  longint unsigned total = 0;
  longint unsigned quantum_sum = 0;
  real worst = 0.0;
  foreach (issued[q]) issued[q] = 0;
  if (dispatches.size() < first + FAIRNESS_WINDOW) begin
    fail($sformatf("%0s: %0d dispatches logged, the window needs %0d", label, dispatches.size(),
                   first + FAIRNESS_WINDOW));
    return 1.0;
  end
  for (int i = first; i < first + FAIRNESS_WINDOW; i++) begin
    issued[dispatches[i].queue] += dispatches[i].nbins;
    total += dispatches[i].nbins;
  end
  for (int q = 0; q < QUEUES; q++) if (mask[q]) quantum_sum += quantum[q];
  for (int q = 0; q < QUEUES; q++) begin
    real share;
    real target;
    if (!mask[q]) continue;
    share = real'(issued[q]) / real'(total);
    target = real'(quantum[q]) / real'(quantum_sum);
    if ((share > target ? share - target : target - share) > worst)
      worst = share > target ? share - target : target - share;
    $display("%0s: queue %0d share %0.4f, target %0.4f", label, q, share, target);
  end
  if (worst > FAIRNESS_LIMIT)
    fail($sformatf("%0s: a share is %0.4f from its target, the limit is %0.2f", label, worst,
                   FAIRNESS_LIMIT));
  return worst;
endfunction

function automatic void check_wait_bound(int unsigned first, bit [7:0] eligible, string label);
  int unsigned last_index[QUEUES];
  int unsigned checked = 0;
  foreach (last_index[q]) last_index[q] = '1;
  for (int i = first; i < dispatches.size(); i++) begin
    int unsigned queue = dispatches[i].queue;
    if (eligible[queue] && last_index[queue] != '1) begin
      int unsigned others[QUEUES];
      foreach (others[q]) others[q] = 0;
      for (int j = last_index[queue] + 1; j < i; j++) others[dispatches[j].queue]++;
      foreach (others[q])
        if (others[q] > 1)
          fail($sformatf("%0s: queue %0d dispatched %0d times between dispatches %0d and %0d of queue %0d",
                         label, q, others[q], last_index[queue], i, queue));
      checked++;
    end
    last_index[queue] = i;
  end
  if (checked == 0) fail($sformatf("%0s: no pair of dispatches to check the wait bound on", label));
endfunction

// every queue backlogged with the given quanta and spectrum sizes
task automatic backlog_run(int unsigned quantum[QUEUES], int unsigned sizes[QUEUES][$],
                           int unsigned jobs_per_queue[QUEUES], string label);
  bit [7:0] eligible = '0;
  bit [7:0] mask = '0;
  real worst;
  u_hbm.set_quick();
  for (int q = 0; q < QUEUES; q++) begin
    int unsigned largest = 0;
    host.setup_queue(q, 7, 4, quantum[q], 0);
    for (int j = 0; j < jobs_per_queue[q]; j++) begin
      int unsigned nbins = sizes[q][j%sizes[q].size()];
      host.post(make_job(q, nbins, QUIET), 0);
      if (nbins > largest) largest = nbins;
    end
    eligible[q] = quantum[q] >= largest;
    mask[q] = 1;
  end
  for (int q = 0; q < QUEUES; q++) host.ring(q);
  clear_monitors();
  for (int q = 0; q < QUEUES; q++) host.enable(q);
  serve_until_done();
  queue_closing();

  // the first round starts while descriptors are still arriving, so it is left out
  worst = dispatch_shares(QUEUES, quantum, mask, label);
  check_wait_bound(QUEUES, eligible, label);
  $display("FAIRNESS %0s %0.4f", build_name, worst);
endtask

// 1. unequal quanta, equal spectra, shares of whole spectra out of 64
task automatic test_fairness_weights();
  int unsigned large_weights[8] = '{16, 12, 10, 8, 6, 5, 4, 3};
  int unsigned small_weights[4] = '{32, 16, 10, 6};
  int unsigned weights[QUEUES];
  int unsigned quantum[QUEUES];
  int unsigned sizes[QUEUES][$];
  int unsigned jobs[QUEUES];
  int unsigned nbins = 256;
  int unsigned heaviest;
  begin_queue_test(400000);
  foreach (weights[q]) weights[q] = (QUEUES == 8) ? large_weights[q%8] : small_weights[q%4];
  heaviest = weights[0];
  foreach (weights[q]) begin
    quantum[q] = nbins * weights[q] / heaviest;
    sizes[q].push_back(nbins);
    jobs[q] = (3 * weights[q] + 1) / 2 + 3;
  end
  backlog_run(quantum, sizes, jobs, "fairness_weights");
endtask

// 2. equal quanta, mixed spectrum sizes, quantum equal to the smallest spectrum
task automatic test_fairness_mixed();
  int unsigned quantum[QUEUES];
  int unsigned sizes[QUEUES][$];
  int unsigned jobs[QUEUES];
  int unsigned smallest;
  begin_queue_test(600000);
  // sizes picked so that an ideal round-robin stays inside the limit over any 64 dispatches
  smallest = (QUEUES == 8) ? 1024 : 512;
  for (int q = 0; q < QUEUES; q++) begin
    if (QUEUES == 8) begin
      case (q)
        1: sizes[q] = '{1024, 1088};
        2: sizes[q] = '{1024, 1056, 1088};
        3, 5: sizes[q] = '{1056};
        4: sizes[q] = '{1024, 1056};
        default: sizes[q] = '{1024};
      endcase
    end else begin
      case (q)
        1: sizes[q] = '{544};
        2: sizes[q] = '{512, 576};
        3: sizes[q] = '{576, 544};
        default: sizes[q] = '{512};
      endcase
    end
  end
  foreach (quantum[q]) begin
    quantum[q] = smallest;
    jobs[q] = (FAIRNESS_WINDOW + 2 * QUEUES) / QUEUES + 4;
  end
  backlog_run(quantum, sizes, jobs, "fairness_mixed");
endtask

// 3. one queue cannot reserve its quota for many rounds, then its host catches up
task automatic test_ring_blocked_release();
  localparam int unsigned BLOCKED = 1;
  int unsigned nbins = 512;
  int unsigned quantum[QUEUES];
  bit [7:0] all = '0;
  int unsigned release_index;
  int unsigned early;
  real worst;
  rsy_job job;
  begin_queue_test(600000);
  u_hbm.set_quick();
  for (int q = 0; q < QUEUES; q++) begin
    int unsigned count = (q == BLOCKED) ? 2 + FAIRNESS_WINDOW / QUEUES + 4
                                        : 8 + FAIRNESS_WINDOW / QUEUES + 4;
    quantum[q] = nbins;
    all[q] = 1;
    if (q == BLOCKED) host.setup_queue(q, 7, 7, nbins, 64);
    else host.setup_queue(q, 7, 4, nbins, 0);
    for (int j = 0; j < count; j++) begin
      if (q == BLOCKED) begin
        job = make_job(q, nbins, FLOOD);
        job.window = 8;
        host.post(job, 0);
        require(job.accepted.size() == 64, $sformatf("model gives %0d records, 64 needed",
                                                     job.accepted.size()));
      end else begin
        host.post(make_job(q, nbins, QUIET), 0);
      end
    end
    host.ring(q);
  end
  hold_doorbell[BLOCKED] = 1;
  clear_monitors();
  for (int q = 0; q < QUEUES; q++) host.enable(q);

  // two jobs fill the ring, then the queue waits for CAND_HEAD
  while (dispatches.size() < 8 * QUEUES) serve_all();
  require(dispatch_count(BLOCKED) == 2,
          $sformatf("blocked queue dispatched %0d times with a full ring", dispatch_count(BLOCKED)));
  host.apb.read_expect(queue_register(BLOCKED, RSY_QR_CAND_TAIL), 128, "CAND_TAIL of the full ring");
  hold_doorbell[BLOCKED] = 0;
  release_index = dispatches.size();
  release_ring(BLOCKED);
  serve_until_done();
  queue_closing();

  early = 0;
  for (int i = release_index; i < release_index + QUEUES && i < dispatches.size(); i++)
    if (dispatches[i].queue == BLOCKED) early++;
  require(early <= 2, $sformatf("released queue took %0d of the next %0d dispatches", early, QUEUES));
  worst = dispatch_shares(release_index, quantum, all, "after release");
  check_wait_bound(release_index, all, "after release");
  $display("%0s: worst share deviation %0.4f after release", test_name, worst);
endtask

// bins per cycle of each queue over a fixed number of cycles once every queue is running
task automatic isolation_rates(bit flood, int unsigned flooder, bit [7:0] mask,
                               bit sparse, int unsigned nbins, int unsigned jobs_per_queue,
                               longint unsigned window, output real rate[QUEUES]);
  bit feeding = sparse;
  bit measured = 0;
  int unsigned completed_before = host.completed.size();
  for (int q = 0; q < QUEUES; q++) begin
    if (!mask[q]) continue;
    // the ring holds several quotas, so a queue is never short of space while the host
    // is still handling a completion
    if (!host.queues[q].configured) host.setup_queue(q, 7, 13, nbins, 1024);
    if (q == flooder && flood) move_rings(q, 7, 15, nbins, nbins * LEVELS);
    else move_rings(q, 7, 13, nbins, 1024);
    if (q == flooder && sparse) continue;
    for (int j = 0; j < jobs_per_queue; j++) host.post(make_job(q, nbins, (q == flooder && flood) ? FLOOD : ORDINARY), 0);
    host.ring(q);
  end
  clear_monitors();
  for (int q = 0; q < QUEUES; q++) if (mask[q]) host.enable(q);

  fork
    begin
      int unsigned running = 0;
      foreach (mask[q]) if (mask[q]) running++;
      while (dispatches.size() < running) @(posedge clk);
      count_bins = 1;
      repeat (window) @(posedge clk);
      count_bins = 0;
      measured = 1;
      feeding = 0;
    end
    if (sparse) begin
      served_apart[flooder] = 1;
      while (feeding) begin
        rsy_job job = make_job(flooder, nbins, flood ? FLOOD : ORDINARY);
        host.post(job);
        while (!job.done) begin
          host.idle(SERVICE_POLL);
          serve(flooder);
        end
      end
      served_apart[flooder] = 0;
    end
    serve_until_done(~(8'(sparse) << flooder));
  join
  serve_until_done();
  require(measured, "the measurement window did not close");
  begin
    longint unsigned charged = 0;
    int unsigned jobs = 0;
    for (int i = completed_before; i < host.completed.size(); i++)
      if (host.completed[i].queue == flooder) begin
        charged += host.completed[i].completion[RSY_CW_CHARGE];
        jobs++;
      end
    $display("%0s: %0s run, queue %0d dispatched %0d times in all, %0d jobs charged %0d cycles for credit",
             test_name, flood ? "flooding" : "ordinary", flooder, dispatch_count(flooder), jobs,
             charged);
  end
  foreach (rate[q]) rate[q] = real'(queue_bins[q]) / real'(window);
  for (int q = 0; q < QUEUES; q++) begin
    if (mask[q]) begin
      $display("%0s: %0s run, queue %0d issued %0d bins in %0d cycles", test_name,
               flood ? "flooding" : "ordinary", q, queue_bins[q], window);
      host.enable(q, 0);
    end
  end
endtask

function automatic real isolation_cut(real base[QUEUES], real loaded[QUEUES], bit [7:0] mask,
                                      int unsigned flooder);
  real worst = -100.0;
  for (int q = 0; q < QUEUES; q++) begin
    real cut;
    if (!mask[q] || q == flooder) continue;
    if (base[q] <= 0.0) begin
      fail($sformatf("queue %0d issued nothing in the ordinary run", q));
      continue;
    end
    cut = 100.0 * (base[q] - loaded[q]) / base[q];
    $display("%0s: queue %0d %0.4f bins per cycle, %0.4f with the flood, cut %0.2f%%", test_name,
             q, base[q], loaded[q], cut);
    if (cut > worst) worst = cut;
  end
  if (worst >= ISOLATION_LIMIT)
    fail($sformatf("a queue lost %0.2f%% of its bins per cycle to the flooding queue", worst));
  return worst;
endfunction

// 4. a queue at zero thresholds and a large quota beside ordinary queues
task automatic test_isolation();
  int unsigned nbins = 1024;
  int unsigned rounds = 64;
  longint unsigned window = rounds * QUEUES * nbins;
  bit [7:0] mask = 8'((1 << QUEUES) - 1);
  real base[QUEUES];
  real loaded[QUEUES];
  real worst;
  begin_queue_test(4000000);
  isolation_rates(0, 0, mask, 0, nbins, rounds + 6, window, base);
  isolation_rates(1, 0, mask, 0, nbins, rounds + 6, window, loaded);
  queue_closing();
  worst = isolation_cut(base, loaded, mask, 0);
  $display("ISOLATION %0s %0.2f", build_name, worst);
endtask

// 5. the flooding queue posts each job after the previous completion
task automatic test_isolation_sparse();
  int unsigned nbins = 1024;
  longint unsigned window = 96 * nbins;
  real base[QUEUES];
  real loaded[QUEUES];
  real worst;
  begin_queue_test(3000000);
  isolation_rates(0, 0, 8'h3, 1, nbins, 106, window, base);
  isolation_rates(1, 0, 8'h3, 1, nbins, 106, window, loaded);
  queue_closing();
  worst = isolation_cut(base, loaded, 8'h3, 0);
  $display("ISOLATION %0s %0.2f", build_name, worst);
endtask

// 6. the per-spectrum quota runs out on the job's last bin
task automatic test_quota_last_item();
  int unsigned nbins = 8 * BINS_PER_BEAT;
  int unsigned power[];
  int unsigned thresh[];
  rsy_ref_cand_t candidates[$];
  rsy_spectrum spectrum;
  int unsigned before_last = 0;
  int unsigned on_last = 0;
  int unsigned quotas[4];
  begin_queue_test(400000);
  host.setup_queue(0, 6, 14, 4096, 4096);
  host.setup_queue(1, 6, 14, 4096, 4096);
  host.enable(0);
  host.enable(1);

  gen.noise(nbins, power);
  power[nbins-1] = 65535;
  power[nbins-2] = 30000;
  spectrum = host.new_spectrum(power);
  spectrum.compute(host.model);
  noise_thresholds(3, thresh);
  host.model.candidates(spectrum.sums, thresh, 2, candidates);
  foreach (candidates[i]) begin
    if (candidates[i].bin == nbins - 1) on_last++;
    else before_last++;
  end
  require(on_last >= 2 && before_last >= 1,
          $sformatf("model gives %0d candidates on the last bin and %0d before it", on_last,
                    before_last));
  quotas = '{before_last + 1, before_last + on_last, before_last, 4096};

  // the quota is copied at dispatch, so each job waits for the one before it
  foreach (quotas[i]) begin
    rsy_job job;
    host.set_quota(0, quotas[i]);
    job = host.new_job(0, spectrum, 2, thresh);
    host.post(job);
    host.post(make_job(1, 16 * BINS_PER_BEAT, ORDINARY));
    $display("%0s: quota %0d, %0d records and %0d drops expected", test_name, quotas[i],
             job.accepted.size(), job.dropped);
    serve_until_done();
  end
  queue_closing();
endtask

// 7. per-interval quota across interval boundaries
task automatic test_quota_interval();
  localparam int unsigned INTERVAL_CYCLES = 256;
  int unsigned interval_quota[2] = '{12, 7};
  longint unsigned written;
  int found_delta = -1000;
  int unsigned interval_drop_total = 0;
  int unsigned boundary_jobs = 0;
  begin_queue_test(600000);
  host.setup_queue(0, 6, 12, 1024, 40);
  host.setup_queue(1, 6, 12, 1024, 4096);
  foreach (interval_quota[q]) begin
    host.apb.write_ok(queue_register(q, RSY_QR_QUOTA_INTERVAL), interval_quota[q]);
    interval_mode[q] = 1;
  end
  log_hits = 1;
  host.apb.write_ok(RSY_REG_INTERVAL, INTERVAL_CYCLES);
  written = cycles;
  for (int j = 0; j < 6; j++) begin
    rsy_job job = make_job(j % 2, 32 * BINS_PER_BEAT, ORDINARY, 1);
    int unsigned thresh[];
    noise_thresholds(1, thresh);
    job.thresh = thresh;
    job.window = 2;
    host.post(job);
  end
  host.enable(0);
  host.enable(1);
  serve_until_done();
  log_hits = 0;
  host.apb.write_ok(RSY_REG_INTERVAL, 0);
  queue_closing();

  // the peak stream of each queue must be the model's candidates in order
  for (int q = 0; q < 2; q++) begin
    int unsigned index = 0;
    foreach (hits[i]) if (hits[i].queue == q) index++;
    require(index == interval_flags[q].size(),
            $sformatf("queue %0d: %0d candidates left the peak units, the model gives %0d", q,
                      index, interval_flags[q].size()));
  end

  // find the filter's offset from the peak outputs, then no interval may pass its quota
  for (int delta = -8; delta <= 24 && found_delta == -1000; delta++) begin
    bit holds = 1;
    for (int q = 0; q < 2 && holds; q++) begin
      int unsigned index = 0;
      longint window = -1;
      int unsigned count = 0;
      foreach (hits[i]) begin
        longint slot_window;
        if (hits[i].queue != q) continue;
        if (index >= interval_flags[q].size()) break;
        slot_window = (longint'(hits[i].cycle) + delta - longint'(written)) / longint'(INTERVAL_CYCLES);
        if (slot_window != window) begin
          window = slot_window;
          count = 0;
        end
        if (!spectrum_drop_flags[q][index]) begin
          if (interval_flags[q][index]) begin
            if (count >= interval_quota[q]) holds = 0;
            count++;
          end else if (count < interval_quota[q]) begin
            holds = 0;
          end
        end
        index++;
      end
    end
    if (holds) found_delta = delta;
  end
  require(found_delta != -1000,
          "no filter latency makes every interval keep its quota and drop only past it");
  for (int q = 0; q < 2; q++) begin
    int unsigned index = 0;
    longint window = -1;
    int unsigned full = 0;
    int unsigned windows = 0;
    int unsigned count = 0;
    foreach (hits[i]) begin
      longint slot_window;
      if (hits[i].queue != q || index >= interval_flags[q].size()) continue;
      slot_window = (longint'(hits[i].cycle) + found_delta - longint'(written)) / longint'(INTERVAL_CYCLES);
      if (slot_window != window) begin
        if (count == interval_quota[q]) full++;
        window = slot_window;
        windows++;
        count = 0;
      end
      if (interval_flags[q][index]) count++;
      index++;
    end
    if (count == interval_quota[q]) full++;
    $display("%0s: queue %0d had candidates in %0d intervals and filled its quota in %0d", test_name,
             q, windows, full);
  end
  $display("%0s: accepted and dropped records fit the intervals with the filter %0d cycles after the peak outputs",
           test_name, found_delta);

  for (int q = 0; q < 2; q++) begin
    bit dropped = 0;
    interval_drop_total += expect_drop_interval[q];
    for (int i = 0; i < interval_flags[q].size(); i++) begin
      if (!interval_flags[q][i] && !spectrum_drop_flags[q][i]) dropped = 1;
      else if (interval_flags[q][i] && dropped) begin
        boundary_jobs++;
        break;
      end
    end
  end
  require(interval_drop_total > 0 && boundary_jobs == 2,
          $sformatf("stimulus: %0d interval drops, %0d queues accepting after a drop",
                    interval_drop_total, boundary_jobs));
endtask

// 8. a queue whose host never frees its candidate ring
task automatic test_ring_full_own();
  rsy_job job;
  bit [31:0] status;
  begin_queue_test(800000);
  host.setup_queue(0, 6, 6, 4096, 32);
  host.setup_queue(1, 6, 14, 4096, 4096);
  for (int j = 0; j < 5; j++) begin
    job = make_job(0, 8 * BINS_PER_BEAT, FLOOD);
    host.post(job);
    require(job.accepted.size() == 32, "flooding job does not fill its quota");
  end
  for (int j = 0; j < 6; j++) host.post(make_job(1, 1024, ORDINARY));
  hold_doorbell[0] = 1;
  host.enable(0);
  host.enable(1);
  serve_until_done(8'h2);
  host.idle(2000);
  serve(0);
  require(dispatch_count(0) == 2,
          $sformatf("queue with a full ring dispatched %0d jobs", dispatch_count(0)));
  require(host.queues[0].pending.size() == 3, "full-ring queue completed more than two jobs");
  host.apb.read_expect(queue_register(0, RSY_QR_CAND_TAIL), 64, "CAND_TAIL of the full ring");
  read_status(0, status);
  require(status[5:4] == 0 && status[RSY_QS_BUSY] == 0,
          $sformatf("QSTATUS 0x%0h of the waiting queue", status));

  hold_doorbell[0] = 0;
  release_ring(0);
  serve_until_done();
  queue_closing();
endtask

// abort helpers

task automatic abort_queue(int unsigned queue, output longint unsigned when);
  host.apb.write_ok(queue_register(queue, RSY_QR_CTRL), 32'h4);
  when = cycles;
endtask

task automatic reenable(int unsigned queue);
  host.apb.write_ok(queue_register(queue, RSY_QR_CTRL), 32'h1);
endtask

function automatic bit reads_outstanding(longint unsigned base, longint unsigned bytes);
  foreach (u_hbm.reads[i])
    if (u_hbm.reads[i].address >= base && u_hbm.reads[i].address < base + bytes) return 1;
  return 0;
endfunction

// marks the queue's jobs dispatched since the mark as aborted, and bounds their records
function automatic int unsigned mark_aborted(int unsigned queue, int unsigned from,
                                             longint unsigned abort_cycle);
  int unsigned count = 0;
  for (int i = from; i < dispatches.size(); i++) begin
    if (dispatches[i].queue != queue) continue;
    if (dispatches[i].cycle > abort_cycle + ABORT_REACH) begin
      fail($sformatf("queue %0d dispatched at cycle %0d, after its abort at %0d", queue,
                     dispatches[i].cycle, abort_cycle));
    end else begin
      rsy_job job = find_pending(queue, dispatches[i].tag);
      bit finished = 0;
      foreach (host.completed[c])
        if (host.completed[c].queue == queue && host.completed[c].tag == dispatches[i].tag) finished = 1;
      if (job == null) begin
        if (!finished)
          fail($sformatf("queue %0d dispatched tag 0x%08h, which is not posted", queue,
                         dispatches[i].tag));
      end else begin
        expect_outcome(job, RSY_ST_ABORTED);
        cut_points[job_key(job)] = '{dispatches[i].slot, dispatches[i].cycle, abort_cycle + CUT_REACH};
        count++;
      end
    end
  end
  return count;
endfunction

task automatic no_writes_since(int unsigned queue, longint unsigned since, string what);
  require(last_aw_cycle[queue] < since || aw_count[queue] == 0,
          $sformatf("queue %0d wrote at cycle %0d, %0s at %0d", queue, last_aw_cycle[queue], what,
                    since));
endtask

// 9. abort in four phases of a job, another queue running beside it
task automatic test_abort_phases();
  localparam int unsigned Q = 0;
  localparam int unsigned OTHER = 1;
  longint unsigned abort_cycle;
  longint unsigned done_cycle;
  bit [31:0] status;
  rsy_job job;
  rsy_job other_job;
  int unsigned mark;
  int unsigned reads_before;
  int unsigned near = 0;
  int unsigned raced_before = 0;
  int unsigned raced_after = 0;
  begin_queue_test(2000000);
  log_hits = 1;
  host.setup_queue(Q, 6, 14, 4096, 4096);
  host.setup_queue(OTHER, 6, 14, 4096, 4096);
  host.enable(OTHER);

  // a: head descriptor read outstanding
  progress("abort with the descriptor read outstanding");
  u_hbm.set_latency(300, 400);
  job = make_job(Q, 16 * BINS_PER_BEAT, ORDINARY);
  host.post(job);
  host.post(make_job(OTHER, 32 * BINS_PER_BEAT, ORDINARY));
  mark = dispatches.size();
  reads_before = desc_reads[Q].size();
  host.enable(Q);
  while (desc_reads[Q].size() == reads_before) @(posedge clk);
  abort_queue(Q, abort_cycle);
  require(reads_outstanding(host.queues[Q].desc_base, RSY_DESC_BYTES << 6),
          "descriptor read returned before the abort");
  while (reads_outstanding(host.queues[Q].desc_base, RSY_DESC_BYTES << 6)) begin
    read_status(Q, status);
    if (!reads_outstanding(host.queues[Q].desc_base, RSY_DESC_BYTES << 6)) break;
    require(!status[RSY_QS_ABORT_DONE] && status[RSY_QS_BUSY] && !status[RSY_QS_IDLE],
            $sformatf("QSTATUS 0x%0h with the stale descriptor read outstanding", status));
  end
  wait_status(Q, RSY_QS_ABORT_DONE, 1, 200, "abort done after the stale read");
  host.idle(100);
  require(dispatch_count(Q, mark) == 0, "stale descriptor dispatched");
  reads_before = desc_reads[Q].size();
  reenable(Q);
  serve_until_done();
  require(desc_reads[Q].size() == reads_before + 1 && desc_reads[Q][reads_before] == desc_reads[Q][0],
          "descriptor not read again from the same slot after the abort");
  begin
    longint unsigned dispatched = 0;
    longint unsigned returned = desc_returns[Q].size() > 0 ? desc_returns[Q][$] : '1;
    for (int i = mark; i < dispatches.size(); i++) if (dispatches[i].queue == Q) dispatched = dispatches[i].cycle;
    require(dispatch_count(Q, mark) == 1 && dispatched > returned,
            $sformatf("%0d dispatches after re-enable, the last at cycle %0d, descriptor back at %0d",
                      dispatch_count(Q, mark), dispatched, returned));
  end

  // b: in the cycle of the queue's dispatch, by sweeping the delay from the descriptor's arrival
  progress("abort around the dispatch cycle");
  u_hbm.set_quick();
  // the dispatch follows the descriptor's arrival by a few cycles, so steps of one cycle
  // put an abort on the dispatch cycle itself
  for (int trial = 0; trial < 42; trial++) begin
    int unsigned delay = trial % 14;
    int unsigned returns;
    int unsigned aborted;
    host.apb.write_ok(queue_register(Q, RSY_QR_CTRL), 0);
    job = make_job(Q, 8 * BINS_PER_BEAT, ORDINARY);
    host.post(job);
    mark = dispatches.size();
    returns = desc_returns[Q].size();
    reenable(Q);
    while (desc_returns[Q].size() == returns) @(posedge clk);
    repeat (delay) @(posedge clk);
    abort_queue(Q, abort_cycle);
    wait_status(Q, RSY_QS_ABORT_DONE, 1, 2000, "abort done near the dispatch");
    done_cycle = cycles;
    aborted = mark_aborted(Q, mark, abort_cycle);
    for (int i = mark; i < dispatches.size(); i++)
      if (dispatches[i].queue == Q) begin
        longint offset = longint'(dispatches[i].cycle) - longint'(abort_cycle);
        if (offset >= -2 && offset <= ABORT_REACH) near++;
      end
    if (aborted > 0) raced_after++;
    else raced_before++;
    host.idle(50);
    no_writes_since(Q, done_cycle, "after abort done");
    if (aborted == 0) reenable(Q);
    serve_until_done();
  end
  $display("%0s: %0d aborts before the dispatch, %0d after it, %0d within a few cycles of it",
           test_name, raced_before, raced_after, near);
  require(raced_before > 0 && raced_after > 0,
          "the sweep did not place an abort on both sides of a dispatch");

  // c: while the job is prefetching, before its first burst and with bursts outstanding
  progress("abort while prefetching");
  u_hbm.set_latency(300, 450);
  for (int variant = 0; variant < 2; variant++) begin
    longint unsigned dispatched;
    reenable(Q);
    job = make_job(Q, 64 * BINS_PER_BEAT, ORDINARY, 1);
    host.post(job);
    mark = dispatches.size();
    while (dispatch_count(Q, mark) == 0) @(posedge clk);
    dispatched = cycles;
    if (variant == 0) begin
      repeat (2) @(posedge clk);
      require(!reads_outstanding(job.spectrum_address, 2 * job.nbins),
              "spectrum read issued in the cycles after dispatch");
    end else begin
      other_job = make_job(OTHER, 32 * BINS_PER_BEAT, ORDINARY, 1);
      host.post(other_job);
      while (!reads_outstanding(job.spectrum_address, 2 * job.nbins) && cycles < dispatched + 500)
        @(posedge clk);
      repeat (10) @(posedge clk);
      require(reads_outstanding(job.spectrum_address, 2 * job.nbins),
              "no spectrum read outstanding");
    end
    abort_queue(Q, abort_cycle);
    require(mark_aborted(Q, mark, abort_cycle) == 1, "prefetching job not marked");
    wait_status(Q, RSY_QS_ABORT_DONE, 1, 5000, "abort done while prefetching");
    require(!reads_outstanding(job.spectrum_address, 2 * job.nbins),
            "abort done with the aborted job's bursts outstanding");
    done_cycle = cycles;
    host.idle(50);
    no_writes_since(Q, done_cycle, "after abort done");
    serve_until_done();
  end

  // d: while issuing, with bursts still outstanding
  progress("abort while draining");
  u_hbm.set_latency(200, 450);
  reenable(Q);
  job = make_job(Q, 256 * BINS_PER_BEAT, ORDINARY, 1);
  host.post(job);
  mark = dispatches.size();
  while (dispatch_count(Q, mark) == 0) @(posedge clk);
  other_job = make_job(OTHER, 64 * BINS_PER_BEAT, ORDINARY, 1);
  host.post(other_job);
  begin
    int unsigned slot = 0;
    for (int i = mark; i < dispatches.size(); i++) if (dispatches[i].queue == Q) slot = dispatches[i].slot;
    while (slot_bins[slot] < job.nbins / 3) @(posedge clk);
  end
  require(reads_outstanding(job.spectrum_address, 2 * job.nbins),
          "no spectrum read outstanding mid-job");
  abort_queue(Q, abort_cycle);
  require(mark_aborted(Q, mark, abort_cycle) == 1, "draining job not marked");
  wait_status(Q, RSY_QS_ABORT_DONE, 1, 20000, "abort done while draining");
  done_cycle = cycles;
  serve_until_done();
  no_writes_since(Q, done_cycle, "after abort done");
  require(job.done && job.completion[RSY_CW_BINS] < job.nbins,
          $sformatf("job aborted mid-way issued %0d of %0d bins", job.completion[RSY_CW_BINS],
                    job.nbins));

  // the queue runs normally afterwards
  reenable(Q);
  host.post(make_job(Q, 32 * BINS_PER_BEAT, ORDINARY));
  host.post(make_job(OTHER, 32 * BINS_PER_BEAT, ORDINARY));
  serve_until_done();
  log_hits = 0;
  queue_closing();
endtask

// 10. after an abort fetching resumes at the oldest undispatched descriptor
task automatic test_abort_resume();
  localparam int unsigned Q = 1;
  rsy_job jobs[$];
  longint unsigned abort_cycle;
  int unsigned reads_before;
  int unsigned aborted;
  int unsigned first_left = '1;
  begin_queue_test(1500000);
  log_hits = 1;
  host.setup_queue(0, 6, 14, 4096, 4096);
  host.setup_queue(Q, 6, 14, 4096, 4096);
  host.enable(0);
  for (int j = 0; j < 6; j++) begin
    jobs.push_back(make_job(Q, (j < 2 ? 128 : 16) * BINS_PER_BEAT, ORDINARY, j < 2));
    host.post(jobs[j]);
  end
  host.enable(Q);

  // both job slots taken and the next descriptor held
  while (dispatch_count(Q) < 2 || desc_returns[Q].size() < 3) @(posedge clk);
  repeat (200) @(posedge clk);
  abort_queue(Q, abort_cycle);
  for (int j = 0; j < 3; j++) host.post(make_job(0, 64 * BINS_PER_BEAT, ORDINARY));
  aborted = mark_aborted(Q, 0, abort_cycle);
  require(aborted == 2, $sformatf("%0d jobs in the slots at the abort, 2 expected", aborted));
  wait_status(Q, RSY_QS_ABORT_DONE, 1, 40000, "abort done");
  while (host.queues[Q].pending.size() > 6 - aborted) serve_all();
  require(host.queues[Q].pending.size() == 6 - aborted,
          $sformatf("%0d jobs left after aborting %0d", host.queues[Q].pending.size(), aborted));

  // one more descriptor posted while the queue is off
  jobs.push_back(make_job(Q, 16 * BINS_PER_BEAT, ORDINARY));
  host.post(jobs[6]);
  first_left = host.queues[Q].pending[0].pointer;
  reads_before = desc_reads[Q].size();
  reenable(Q);
  serve_until_done();
  require(desc_reads[Q].size() > reads_before
          && desc_reads[Q][reads_before] == host.queues[Q].desc_base
             + RSY_DESC_BYTES * (first_left % (1 << host.queues[Q].desc_size_log2)),
          "fetching did not resume at the oldest undispatched descriptor");
  require(dispatch_count(Q) == 7, $sformatf("%0d dispatches for 7 descriptors", dispatch_count(Q)));
  log_hits = 0;
  queue_closing();
endtask

// reads of one beat of a spectrum return an error
function automatic void spectrum_error(rsy_job job, int unsigned bin, bit [1:0] resp);
  longint unsigned address = job.spectrum_address + 2 * bin;
  address -= address % BEAT_BYTES;
  host.memory.add_read_error(address, BEAT_BYTES, resp);
endfunction

function automatic void limit_to_fail(rsy_job job);
  foreach (dispatches[i]) begin
    if (dispatches[i].tag == job.tag && dispatches[i].queue == job.queue) begin
      int unsigned slot = dispatches[i].slot;
      if (fail_cycle[slot] == 0) fail("no read error was marked on the job's slot");
      else cut_points[job_key(job)] = '{slot, dispatches[i].cycle, fail_cycle[slot] + CUT_REACH};
    end
  end
endfunction

// 11. a read error (SLVERR, or DECERR with +DECERR) in the middle of a rising run of sums
task automatic test_read_error_cutoff();
  rsy_job ramp;
  rsy_job other;
  begin_queue_test(800000);
  log_hits = 1;
  host.setup_queue(0, 6, 12, 65536, 4096);
  host.setup_queue(1, 6, 12, 65536, 4096);
  ramp = make_job(0, 128 * BINS_PER_BEAT, RAMP, 1);
  host.post(ramp, 0);
  foreach (ramp.candidates[i])
    require(ramp.candidates[i].bin == ramp.nbins - 1,
            $sformatf("ramp has a candidate at bin %0d", ramp.candidates[i].bin));
  spectrum_error(ramp, ramp.nbins / 2 + 3 * BINS_PER_BEAT,
                 $test$plusargs("DECERR") ? RSY_RESP_DECERR : RSY_RESP_SLVERR);
  expect_outcome(ramp, RSY_ST_READ_ERROR);
  expect_read_errors[0] = 1;
  other = make_job(1, 96 * BINS_PER_BEAT, ORDINARY, 1);
  host.post(other, 0);
  host.ring(0);
  host.enable(0);
  while (dispatches.size() == 0) @(posedge clk);
  host.ring(1);
  host.enable(1);
  fork
    begin
      while (fail_cycle[0] == 0 && fail_cycle[1] == 0 && !ramp.done) @(posedge clk);
      limit_to_fail(ramp);
    end
    serve_until_done();
  join
  require(ramp.completion[RSY_CW_RECORDS] == 0 && ramp.completion[RSY_CW_BINS] < ramp.nbins / 2 + 3 * BINS_PER_BEAT,
          $sformatf("cut job wrote %0d records and issued %0d bins", ramp.completion[RSY_CW_RECORDS],
                    ramp.completion[RSY_CW_BINS]));
  host.memory.read_errors.delete();
  host.post(make_job(0, 32 * BINS_PER_BEAT, RAMP, 1));
  serve_until_done();
  log_hits = 0;
  queue_closing();
endtask

// 12. SLVERR on one burst of one job while another queue's job prefetches
task automatic test_slverr_one_stream();
  rsy_job failing;
  rsy_job other;
  begin_queue_test(800000);
  log_hits = 1;
  host.setup_queue(0, 6, 12, 65536, 4096);
  host.setup_queue(1, 6, 12, 65536, 4096);
  failing = make_job(0, 96 * BINS_PER_BEAT, ORDINARY, 1);
  failing.window = 3;
  host.post(failing);
  spectrum_error(failing, failing.nbins / 3, RSY_RESP_SLVERR);
  expect_outcome(failing, RSY_ST_READ_ERROR);
  expect_read_errors[0] = 1;
  host.enable(0);
  while (dispatches.size() == 0) @(posedge clk);
  other = make_job(1, 96 * BINS_PER_BEAT, ORDINARY, 1);
  host.post(other);
  host.enable(1);
  fork
    begin
      while (fail_cycle[0] == 0 && fail_cycle[1] == 0 && !failing.done) @(posedge clk);
      limit_to_fail(failing);
    end
    serve_until_done();
  join
  require(dispatches.size() == 2 && dispatches[1].queue == 1
          && dispatches[1].cycle < fail_cycle[dispatches[0].slot],
          "the other queue's job was not dispatched before the error");
  host.memory.read_errors.delete();
  host.post(make_job(0, 32 * BINS_PER_BEAT, ORDINARY, 1));
  host.post(make_job(1, 32 * BINS_PER_BEAT, ORDINARY, 1));
  serve_until_done();
  log_hits = 0;
  queue_closing();
endtask

// 13. DECERR (or SLVERR with +SLVERR) on a descriptor read halts only its queue
task automatic test_desc_decerr();
  bit [31:0] value;
  int unsigned reads_at_halt;
  bit [1:0] response = $test$plusargs("SLVERR") ? RSY_RESP_SLVERR : RSY_RESP_DECERR;
  begin_queue_test(800000);
  host.setup_queue(0, 3, 14, 4096, 4096);
  host.setup_queue(1, 6, 14, 4096, 4096);
  host.post(make_job(0, 32 * BINS_PER_BEAT, ORDINARY));
  host.memory.add_read_error(host.queues[0].desc_base + RSY_DESC_BYTES, RSY_DESC_BYTES, response);
  host.post(make_job(0, 32 * BINS_PER_BEAT, ORDINARY));
  host.post(make_job(0, 32 * BINS_PER_BEAT, ORDINARY));
  for (int j = 0; j < 4; j++) host.post(make_job(1, 48 * BINS_PER_BEAT, ORDINARY));
  host.enable(0);
  host.enable(1);
  serve_until_done(8'h2);
  wait_status(0, RSY_QS_HALT_DESC, 1, 5000, "descriptor error halt");
  reads_at_halt = desc_reads[0].size();
  host.idle(3000);
  serve(0);
  require(host.queues[0].pending.size() == 2 && dispatch_count(0) == 1,
          $sformatf("halted queue: %0d pending, %0d dispatched", host.queues[0].pending.size(),
                    dispatch_count(0)));
  require(desc_reads[0].size() == reads_at_halt && reads_at_halt == 2,
          $sformatf("%0d descriptor reads, 2 expected before the halt", desc_reads[0].size()));
  read_status(0, value);
  require(value[RSY_QS_HALT_DESC] && !value[RSY_QS_HALT_COMPLETION],
          $sformatf("QSTATUS 0x%0h after a descriptor error", value));
  host.apb.read_ok(queue_register(0, RSY_QR_IRQ_STATUS), value);
  require(value[RSY_QI_ERROR], $sformatf("IRQ_STATUS 0x%0h without ERROR", value));
  host.apb.write_ok(queue_register(0, RSY_QR_IRQ_STATUS), 1 << RSY_QI_DONE);
  repeat (2) @(posedge clk);
  require(irq[0] === 1'b1, "irq[0] low with only ERROR pending");
  read_status(1, value);
  require(value[5:4] == 0, $sformatf("queue 1 QSTATUS 0x%0h", value));
  host.apb.read_ok(queue_register(1, RSY_QR_IRQ_STATUS), value);
  require(!value[RSY_QI_ERROR], "queue 1 raised ERROR");

  // a DESC register write clears the halt
  host.enable(0, 0);
  wait_status(0, RSY_QS_IDLE, 1, 2000, "idle after the halt");
  host.memory.read_errors.delete();
  move_rings(0, 3, 14, 4096, 4096);
  read_status(0, value);
  require(!value[RSY_QS_HALT_DESC], $sformatf("QSTATUS 0x%0h after a DESC write", value));
  host.apb.write_ok(queue_register(0, RSY_QR_IRQ_STATUS), 1 << RSY_QI_ERROR);
  host.post(make_job(0, 32 * BINS_PER_BEAT, ORDINARY));
  host.post(make_job(1, 32 * BINS_PER_BEAT, ORDINARY));
  host.enable(0);
  serve_until_done();
  queue_closing();
endtask

// 14. error responses to candidate writes
task automatic test_write_error();
  rsy_job first;
  rsy_job second;
  begin_queue_test(800000);
  host.setup_queue(0, 6, 14, 4096, 4096);
  host.setup_queue(1, 6, 14, 4096, 4096);
  first = make_job(0, 64 * BINS_PER_BEAT, ORDINARY, 1);
  first.thresh[0] = first.thresh[0] / 2;
  host.post(first);
  second = make_job(0, 64 * BINS_PER_BEAT, ORDINARY, 1);
  second.thresh[1] = second.thresh[1] / 2;
  host.post(second);
  require(first.accepted.size() > 8 && second.accepted.size() > 0,
          $sformatf("jobs give %0d and %0d records", first.accepted.size(), second.accepted.size()));

  // the fourth record of the first job and the last record of the second
  host.memory.add_write_error(host.queues[0].cand_base + RSY_REC_BYTES * 3, RSY_REC_BYTES,
                              RSY_RESP_SLVERR);
  host.memory.add_write_error(host.queues[0].cand_base + RSY_REC_BYTES
                              * (first.accepted.size() + second.accepted.size() - 1),
                              RSY_REC_BYTES, RSY_RESP_DECERR);
  expect_outcome(first, RSY_ST_WRITE_ERROR);
  expect_outcome(second, RSY_ST_WRITE_ERROR);
  expect_write_errors[0] = 2;
  for (int j = 0; j < 3; j++) host.post(make_job(1, 48 * BINS_PER_BEAT, ORDINARY));
  host.enable(0);
  host.enable(1);
  serve_until_done();
  require(unwritten_records >= 2, $sformatf("%0d records left unwritten by the failed bursts",
                                           unwritten_records));
  host.memory.write_errors.delete();
  host.post(make_job(0, 32 * BINS_PER_BEAT, ORDINARY));
  serve_until_done();
  queue_closing();
endtask

// 15. an error response to a completion write halts only that queue
task automatic test_completion_write_error();
  rsy_job lost;
  rsy_job held;
  bit [31:0] value;
  int unsigned dispatched;
  begin_queue_test(800000);
  host.setup_queue(0, 3, 14, 4096, 4096);
  host.setup_queue(1, 6, 14, 4096, 4096);
  host.post(make_job(0, 32 * BINS_PER_BEAT, ORDINARY));
  lost = make_job(0, 32 * BINS_PER_BEAT, ORDINARY, 1);
  host.post(lost);
  host.memory.add_write_error(host.queues[0].desc_base + RSY_DESC_BYTES, RSY_DESC_BYTES,
                              RSY_RESP_SLVERR);
  expect_outcome(lost, STATUS_LOST);
  expect_write_errors[0] = 1;
  jobs_slack[0] = 1;
  expect_halt[0] = 6'h20;
  for (int j = 0; j < 5; j++) host.post(make_job(1, 48 * BINS_PER_BEAT, ORDINARY));
  host.enable(0);
  host.enable(1);
  serve_until_done(8'h1);
  wait_status(0, RSY_QS_HALT_COMPLETION, 1, 5000, "completion error halt");
  dispatched = dispatch_count(0);
  held = make_job(0, 32 * BINS_PER_BEAT, ORDINARY);
  host.post(held);
  host.idle(3000);
  require(dispatch_count(0) == dispatched && host.queues[0].pending.size() == 1,
          "halted queue dispatched a job");
  read_status(0, value);
  require(value[RSY_QS_HALT_COMPLETION] && !value[RSY_QS_HALT_DESC],
          $sformatf("QSTATUS 0x%0h after a completion write error", value));
  host.apb.read_ok(queue_register(0, RSY_QR_IRQ_STATUS), value);
  require(value[RSY_QI_ERROR], $sformatf("IRQ_STATUS 0x%0h without ERROR", value));
  host.apb.write_ok(queue_register(0, RSY_QR_IRQ_STATUS), 1 << RSY_QI_DONE);
  repeat (2) @(posedge clk);
  require(irq[0] === 1'b1, "irq[0] low with only ERROR pending");
  serve_until_done(8'h2);
  read_status(1, value);
  require(value[5:4] == 0, $sformatf("queue 1 QSTATUS 0x%0h", value));

  // a DESC register write clears the halt, and the queue runs again
  host.enable(0, 0);
  wait_status(0, RSY_QS_IDLE, 1, 2000, "idle after the halt");
  host.memory.write_errors.delete();
  move_rings(0, 3, 14, 4096, 4096);
  expect_halt[0] = 0;
  host.post(make_job(0, 32 * BINS_PER_BEAT, ORDINARY));
  host.enable(0);
  serve_until_done();
  queue_closing();
endtask

// 16. invalid descriptors behind long jobs, with a ring of two slots
task automatic test_invalid_behind_long();
  rsy_job jobs[$];
  rsy_job job;
  int unsigned order_errors = 0;
  begin_queue_test(1500000);
  host.setup_queue(0, 1, 14, 4096, 4096);
  host.setup_queue(1, 6, 14, 4096, 4096);
  host.enable(0);
  host.enable(1);
  for (int j = 0; j < 3; j++) host.post(make_job(1, 256 * BINS_PER_BEAT, ORDINARY));

  job = make_job(0, 512 * BINS_PER_BEAT, ORDINARY, 1);
  jobs.push_back(job);
  job = make_job(0, 16 * BINS_PER_BEAT, ORDINARY, 1);
  job.window = 0;
  jobs.push_back(job);
  jobs.push_back(make_job(0, 8 * BINS_PER_BEAT, ORDINARY, 1));
  job = make_job(0, 16 * BINS_PER_BEAT, ORDINARY, 1);
  job.spectrum_address += 64;
  jobs.push_back(job);
  job = make_job(0, 16 * BINS_PER_BEAT, ORDINARY, 1);
  job.nbins -= BINS_PER_BEAT / 2;
  jobs.push_back(job);
  jobs.push_back(make_job(0, 256 * BINS_PER_BEAT, ORDINARY, 1));
  job = make_job(0, 16 * BINS_PER_BEAT, ORDINARY, 1);
  job.nbins = 0;
  jobs.push_back(job);
  job = make_job(0, 16 * BINS_PER_BEAT, ORDINARY, 1);
  job.window = 9;
  jobs.push_back(job);
  job = make_job(0, 16 * BINS_PER_BEAT, ORDINARY, 1);
  job.nbins = (1 << RSY_BIN_W) + BINS_PER_BEAT;
  jobs.push_back(job);
  jobs.push_back(make_job(0, 8 * BINS_PER_BEAT, ORDINARY, 1));

  // the ring has two slots, so each post waits for DESC_HEAD and reuses the slot at once
  foreach (jobs[j]) host.post(jobs[j]);
  host.run_until_done();
  foreach (jobs[j]) require(jobs[j].valid == (j inside {0, 2, 5, 9}),
                            $sformatf("job %0d validity in the model", j));
  for (int i = 0; i < completion_writes[0].size(); i++) begin
    longint unsigned expected = host.queues[0].desc_base + RSY_DESC_BYTES * (i % 2);
    if (completion_writes[0][i] != expected) order_errors++;
  end
  require(completion_writes[0].size() == jobs.size() && order_errors == 0,
          $sformatf("%0d completion writes, %0d out of ring order", completion_writes[0].size(),
                    order_errors));
  queue_closing();
endtask

// 17. ring registers refused while the queue is not idle
task automatic refused_ring_writes(int unsigned queue, string phase);
  bit [6:0] offsets[6] = '{RSY_QR_DESC_BASE_LO, RSY_QR_DESC_BASE_HI, RSY_QR_DESC_SIZE,
                           RSY_QR_CAND_BASE_LO, RSY_QR_CAND_BASE_HI, RSY_QR_CAND_SIZE};
  bit [6:0] pointers[4] = '{RSY_QR_DESC_TAIL, RSY_QR_DESC_HEAD, RSY_QR_CAND_HEAD, RSY_QR_CAND_TAIL};
  bit [31:0] previous[4];
  bit [31:0] status;
  read_status(queue, status);
  require(!status[RSY_QS_IDLE] && status[RSY_QS_BUSY],
          $sformatf("%0s: QSTATUS 0x%0h is not busy", phase, status));
  foreach (pointers[p]) host.apb.read_ok(queue_register(queue, pointers[p]), previous[p]);
  foreach (offsets[r]) begin
    bit [15:0] address = queue_register(queue, offsets[r]);
    bit [31:0] original;
    bit [31:0] changed;
    bit [31:0] data;
    bit slverr;
    host.apb.read_ok(address, original);
    case (offsets[r])
      RSY_QR_DESC_SIZE: changed = original == 15 ? 14 : original + 1;
      RSY_QR_CAND_SIZE: changed = original == 24 ? 23 : original + 1;
      RSY_QR_DESC_BASE_HI, RSY_QR_CAND_BASE_HI: changed = original ^ 32'h1;
      default: changed = original ^ 32'h40;
    endcase
    host.apb.write(address, changed, slverr);
    require(slverr, $sformatf("%0s: ring register 0x%02h written while busy", phase, offsets[r]));
    host.apb.read_ok(address, data);
    require(data == original, $sformatf("%0s: register 0x%02h changed from 0x%0h to 0x%0h", phase,
                                        offsets[r], original, data));
  end
  foreach (pointers[p]) begin
    bit [31:0] data;
    host.apb.read_ok(queue_register(queue, pointers[p]), data);
    if (pointers[p] == RSY_QR_DESC_TAIL || pointers[p] == RSY_QR_CAND_HEAD)
      require(data == previous[p], $sformatf("%0s: pointer 0x%02h moved from %0d to %0d", phase,
                                           pointers[p], previous[p], data));
    else
      require(data >= previous[p], $sformatf("%0s: pointer 0x%02h went back from %0d to %0d", phase,
                                           pointers[p], previous[p], data));
  end
endtask

task automatic test_ring_regs_busy();
  rsy_job job;
  int unsigned reads_before;
  begin_queue_test(800000);
  host.setup_queue(0, 4, 14, 4096, 4096);
  host.setup_queue(1, 6, 14, 4096, 4096);
  host.enable(1);
  for (int j = 0; j < 3; j++) host.post(make_job(1, 64 * BINS_PER_BEAT, ORDINARY));

  job = make_job(0, 256 * BINS_PER_BEAT, ORDINARY, 1);
  host.post(job);
  host.enable(0);
  while (dispatch_count(0) == 0) @(posedge clk);
  refused_ring_writes(0, "enabled with a job");
  host.enable(0, 0);
  refused_ring_writes(0, "disabled with a job");
  serve_until_done();

  // a descriptor read outstanding on a disabled queue
  u_hbm.set_latency(400, 450);
  host.post(make_job(0, 16 * BINS_PER_BEAT, ORDINARY));
  reads_before = desc_reads[0].size();
  host.enable(0);
  while (desc_reads[0].size() == reads_before) @(posedge clk);
  host.enable(0, 0);
  require(reads_outstanding(host.queues[0].desc_base, RSY_DESC_BYTES << 4),
          "descriptor read returned previous the writes");
  refused_ring_writes(0, "disabled with a descriptor read");
  wait_status(0, RSY_QS_IDLE, 1, 2000, "idle after the descriptor read");
  host.enable(0);
  serve_until_done();
  u_hbm.set_quick();
  queue_closing();

  // once idle, the write is taken and the pointers clear
  host.enable(0, 0);
  wait_status(0, RSY_QS_IDLE, 1, 2000, "idle at the end");
  host.apb.write_ok(queue_register(0, RSY_QR_DESC_SIZE), 5);
  host.apb.read_expect(queue_register(0, RSY_QR_DESC_SIZE), 5, "DESC_SIZE written while idle");
  host.apb.read_expect(queue_register(0, RSY_QR_DESC_HEAD), 0, "DESC_HEAD after a DESC write");
  host.apb.read_expect(queue_register(0, RSY_QR_DESC_TAIL), 0, "DESC_TAIL after a DESC write");
  host.apb.write_ok(queue_register(0, RSY_QR_CAND_SIZE), 11);
  host.apb.read_expect(queue_register(0, RSY_QR_CAND_TAIL), 0, "CAND_TAIL after a CAND write");
  host.apb.read_expect(queue_register(0, RSY_QR_CAND_HEAD), 0, "CAND_HEAD after a CAND write");
endtask

// 18. move the descriptor ring of a drained queue that holds a descriptor
task automatic test_ring_move_after_drain();
  rsy_job stale;
  rsy_job fresh;
  bit [31:0] value;
  begin_queue_test(800000);
  host.setup_queue(0, 3, 14, 4096, 4096);
  host.setup_queue(1, 6, 14, 4096, 4096);
  host.enable(1);
  for (int j = 0; j < 2; j++) host.post(make_job(1, 64 * BINS_PER_BEAT, ORDINARY));
  host.apb.write_ok(queue_register(0, RSY_QR_CTRL), 32'h3);
  stale = make_job(0, 32 * BINS_PER_BEAT, ORDINARY, 1);
  host.post(stale);
  while (desc_returns[0].size() == 0) @(posedge clk);
  host.idle(50);
  read_status(0, value);
  require(value[RSY_QS_DRAINED] && dispatch_count(0) == 0,
          $sformatf("QSTATUS 0x%0h, %0d dispatches with DRAIN set", value, dispatch_count(0)));
  host.apb.write_ok(queue_register(0, RSY_QR_CTRL), 32'h0);
  wait_status(0, RSY_QS_IDLE, 1, 2000, "idle after drain");

  move_rings(0, 3, 14, 4096, 4096);
  host.apb.read_expect(queue_register(0, RSY_QR_DESC_HEAD), 0, "DESC_HEAD after the move");
  host.apb.read_expect(queue_register(0, RSY_QR_DESC_TAIL), 0, "DESC_TAIL after the move");
  fresh = make_job(0, 32 * BINS_PER_BEAT, ORDINARY, 1);
  host.post(fresh);
  host.post(make_job(0, 16 * BINS_PER_BEAT, ORDINARY, 1));
  host.enable(0);
  serve_until_done();
  begin
    int unsigned first = '1;
    foreach (dispatches[i]) if (dispatches[i].queue == 0 && first == '1) first = i;
    require(first != '1 && dispatches[first].tag == fresh.tag,
            "first job after the move is not the new ring's first descriptor");
    require(dispatch_count(0) == 2, $sformatf("%0d dispatches after the move", dispatch_count(0)));
  end
  queue_closing();
endtask

// 19. the quota raised above the ring while the head descriptor is held
task automatic test_quota_raised();
  rsy_job jobs[4];
  begin_queue_test(800000);
  host.setup_queue(0, 4, 6, 4096, 32);
  host.setup_queue(1, 6, 14, 4096, 4096);
  host.enable(1);
  host.post(make_job(1, 64 * BINS_PER_BEAT, ORDINARY));
  for (int j = 0; j < 3; j++) begin
    jobs[j] = make_job(0, (j < 2 ? 128 : 16) * BINS_PER_BEAT, ORDINARY, 1);
    host.post(jobs[j]);
  end
  host.enable(0);
  while (dispatch_count(0) < 2 || desc_returns[0].size() < 3) @(posedge clk);
  require(dispatch_count(0) == 2, "third job dispatched previous the quota was raised");
  host.set_quota(0, 100);
  jobs[2].valid = 0;
  jobs[2].candidates.delete();
  jobs[2].accepted.delete();
  jobs[2].dropped = 0;
  while (dispatch_count(0) < 3) serve_all();
  host.set_quota(0, 32);
  jobs[3] = make_job(0, 16 * BINS_PER_BEAT, ORDINARY, 1);
  host.post(jobs[3]);
  serve_until_done();
  foreach (dispatches[i])
    if (dispatches[i].tag == jobs[2].tag)
      require(dispatches[i].nbins == 0, "job over the quota dispatched with bins");
  queue_closing();
endtask

// 20. reset with every queue busy, then an access in the first cycle after release
task automatic test_reset_all_queues();
  begin_queue_test(2000000);
  for (int round = 0; round < 3; round++) begin
    bit [31:0] data;
    bit slverr;
    for (int q = 0; q < QUEUES; q++) begin
      host.setup_queue(q, 5, 14, 4096, 4096);
      host.enable(q);
      for (int j = 0; j < 2; j++) host.post(make_job(q, 32 * BINS_PER_BEAT, ORDINARY, 1));
    end
    while (u_hbm.w_beats < 40 + 60 * round || dispatches.size() < 2) @(posedge clk);
    repeat (host.random.range(0, 40)) @(posedge clk);

    #(CLOCK_HALF / 3);
    rst_n = 0;
    repeat (5) @(posedge clk);
    host.apb.expect_one_wait = 0;
    @(negedge clk);
    rst_n = 1;
    if (round == 1) begin
      // the access starts while the synchronized reset is still asserted
      host.apb.read(RSY_REG_ID, data, slverr);
      require(host.apb.last_waits <= 4, $sformatf("access across the release waited %0d cycles",
                                                  host.apb.last_waits));
    end else begin
      while (in_reset) @(posedge clk);
      if (round == 2) @(posedge clk);
      host.apb.read(RSY_REG_ID, data, slverr);
      require(host.apb.last_waits == 1,
              $sformatf("access in cycle %0d after release took %0d wait states", round / 2,
                        host.apb.last_waits));
    end
    host.apb.expect_one_wait = 1;
    require(!slverr && data == {24'h525359, RSY_BUILD_ID},
            $sformatf("round %0d: ID read 0x%08h with PSLVERR %0d", round, data, slverr));

    for (int q = 0; q < QUEUES; q++) begin
      host.apb.read_expect(queue_register(q, RSY_QR_CTRL), 0, "QCTRL after reset");
      host.apb.read_expect(queue_register(q, RSY_QR_STATUS), 32'h2, "QSTATUS after reset");
      host.apb.read_expect(queue_register(q, RSY_QR_DESC_HEAD), 0, "DESC_HEAD after reset");
      host.apb.read_expect(queue_register(q, RSY_QR_DESC_TAIL), 0, "DESC_TAIL after reset");
      host.apb.read_expect(queue_register(q, RSY_QR_DESC_SIZE), 1, "DESC_SIZE after reset");
      host.apb.read_expect(queue_register(q, RSY_QR_CAND_SIZE), 2, "CAND_SIZE after reset");
      host.apb.read_expect(queue_register(q, RSY_QR_CAND_TAIL), 0, "CAND_TAIL after reset");
      host.apb.read_expect(queue_register(q, RSY_QR_QUANTUM), RSY_QUANTUM_RESET,
                           "QUANTUM after reset");
      host.apb.read_expect(queue_register(q, RSY_QR_IRQ_STATUS), 0, "IRQ_STATUS after reset");
      host.apb.read_expect(queue_register(q, RSY_QR_JOBS), 0, "JOBS after reset");
      host.apb.read_expect(queue_register(q, RSY_QR_RECORDS), 0, "RECORDS after reset");
    end
    host.apb.read_expect(RSY_REG_IRQ_SUMMARY, 0, "IRQ_SUMMARY after reset");
    host.apb.read_expect(RSY_REG_READ_BURSTS_LO, 0, "READ_BURSTS after reset");
    require(irq === '0, "interrupts high after reset");
    repeat (50) @(posedge clk);
    require(u_hbm.reads.size() == 0 && u_hbm.write_address.size() == 0,
            "AXI request after reset with no queue enabled");
    host.forget_queues();
    u_hbm.clear_log();
    u_hbm.spectrum_bursts = 0;
    u_hbm.r_beats = 0;
    clear_monitors();
  end

  for (int q = 0; q < QUEUES; q++) begin
    host.setup_queue(q, 5, 14, 4096, 4096);
    host.enable(q);
    for (int j = 0; j < 2; j++) host.post(make_job(q, 32 * BINS_PER_BEAT, ORDINARY, 1));
  end
  serve_until_done();
  require(dispatches.size() == 2 * QUEUES, $sformatf("%0d dispatches after reset", dispatches.size()));
  queue_closing();
endtask

// 21. sw/rsy_regs.h against the register map seen through APB
function automatic void header_equal(string name, longint unsigned header, longint unsigned spec);
  if (header != spec)
    fail($sformatf("sw/rsy_regs.h %0s is 0x%0h, the specification gives 0x%0h", name, header, spec));
endfunction

typedef struct {
  string name;
  longint unsigned offset;
  longint unsigned reset;
  longint unsigned mask;
  bit writable;
} header_register_t;

// reset value, writable bits and refused writes at the header's offsets
task automatic header_registers(header_register_t list[$], bit [15:0] base, string prefix);
  bit slverr;
  foreach (list[r]) begin
    bit [15:0] address = base + list[r].offset;
    string name = {prefix, list[r].name};
    host.apb.read_expect(address, list[r].reset, {name, " reset by the header"});
    if (list[r].writable) begin
      host.apb.write_ok(address, 32'hffffffff);
      host.apb.read_expect(address, list[r].mask, {name, " mask by the header"});
      host.apb.write_ok(address, list[r].reset);
    end else if (list[r].name != "QCTRL" && list[r].name != "IRQ_STATUS"
                 && list[r].name != "DESC_SIZE" && list[r].name != "CAND_SIZE") begin
      host.apb.write(address, 32'hffffffff, slverr);
      require(slverr, {"write to read-only ", name, " accepted"});
    end
  end
endtask

task automatic test_header_map();
  header_register_t globals[$];
  header_register_t per_queue[$];
  bit [31:0] data;
  bit slverr;
  rsy_job job;
  int unsigned words[16];
  longint unsigned slot;
  longint unsigned cand_address;
  bit [31:0] config_value;
  begin_queue_test(400000);

  // build constants and the ID against the build
  header_equal("RSY_H", rsy_regs_h_pkg::RSY_H, RSY_H);
  header_equal("RSY_LEVELS", rsy_regs_h_pkg::RSY_LEVELS, RSY_LEVELS);
  header_equal("RSY_QUEUES", rsy_regs_h_pkg::RSY_QUEUES, RSY_QUEUES);
  header_equal("RSY_MAX_BINS_LOG2", rsy_regs_h_pkg::RSY_MAX_BINS_LOG2, RSY_BIN_W);
  header_equal("RSY_BEAT_BYTES", rsy_regs_h_pkg::RSY_BEAT_BYTES, BEAT_BYTES);
  header_equal("RSY_BEAT_BINS", rsy_regs_h_pkg::RSY_BEAT_BINS, RSY_BEAT_BINS);
  header_equal("RSY_SUM_BITS", rsy_regs_h_pkg::RSY_SUM_BITS, RSY_SUM_W);
  header_equal("RSY_RECORDS_PER_BEAT", rsy_regs_h_pkg::RSY_RECORDS_PER_BEAT, BEAT_BYTES / 16);
  header_equal("RSY_BUILD_CODE", rsy_regs_h_pkg::RSY_BUILD_CODE, RSY_H == 32 ? 8'h4c : 8'h53);

  host.apb.read_expect(rsy_regs_h_pkg::RSY_REG_ID, rsy_regs_h_pkg::RSY_ID_RESET, "ID by the header");
  host.apb.read_ok(rsy_regs_h_pkg::RSY_REG_CONFIG, config_value);
  require(config_value == rsy_regs_h_pkg::RSY_CONFIG_RESET,
          $sformatf("CONFIG 0x%08h, the header gives 0x%08h", config_value,
                    rsy_regs_h_pkg::RSY_CONFIG_RESET));
  require((config_value & rsy_regs_h_pkg::RSY_CONFIG_H_MASK) >> rsy_regs_h_pkg::RSY_CONFIG_H_SHIFT == RSY_H
          && (config_value & rsy_regs_h_pkg::RSY_CONFIG_LEVELS_MASK) >> rsy_regs_h_pkg::RSY_CONFIG_LEVELS_SHIFT == RSY_LEVELS
          && (config_value & rsy_regs_h_pkg::RSY_CONFIG_QUEUES_MASK) >> rsy_regs_h_pkg::RSY_CONFIG_QUEUES_SHIFT == RSY_QUEUES
          && (config_value & rsy_regs_h_pkg::RSY_CONFIG_MAX_BINS_LOG2_MASK) >> rsy_regs_h_pkg::RSY_CONFIG_MAX_BINS_LOG2_SHIFT == RSY_BIN_W
          && (config_value & rsy_regs_h_pkg::RSY_CONFIG_BEAT_BYTES_MASK) >> rsy_regs_h_pkg::RSY_CONFIG_BEAT_BYTES_SHIFT == BEAT_BYTES,
          $sformatf("CONFIG 0x%08h decoded with the header's fields", config_value));

  // offsets, reset values and writable bits from the specification's tables
  globals = '{
      '{"ID", rsy_regs_h_pkg::RSY_REG_ID, rsy_regs_h_pkg::RSY_ID_RESET, 0, 0},
      '{"CONFIG", rsy_regs_h_pkg::RSY_REG_CONFIG, rsy_regs_h_pkg::RSY_CONFIG_RESET, 0, 0},
      '{"INTERVAL", rsy_regs_h_pkg::RSY_REG_INTERVAL, 0, 32'hffffffff, 1},
      '{"IRQ_SUMMARY", rsy_regs_h_pkg::RSY_REG_IRQ_SUMMARY, 0, 0, 0},
      '{"BUSY_LO", rsy_regs_h_pkg::RSY_REG_BUSY_LO, 0, 0, 0},
      '{"BUSY_HI", rsy_regs_h_pkg::RSY_REG_BUSY_HI, 0, 0, 0},
      '{"STALL_LANE_LO", rsy_regs_h_pkg::RSY_REG_STALL_LANE_LO, 0, 0, 0},
      '{"STALL_LANE_HI", rsy_regs_h_pkg::RSY_REG_STALL_LANE_HI, 0, 0, 0},
      '{"STALL_CREDIT_LO", rsy_regs_h_pkg::RSY_REG_STALL_CREDIT_LO, 0, 0, 0},
      '{"STALL_CREDIT_HI", rsy_regs_h_pkg::RSY_REG_STALL_CREDIT_HI, 0, 0, 0},
      '{"READ_BURSTS_LO", rsy_regs_h_pkg::RSY_REG_READ_BURSTS_LO, 0, 0, 0},
      '{"READ_BURSTS_HI", rsy_regs_h_pkg::RSY_REG_READ_BURSTS_HI, 0, 0, 0},
      '{"READ_BEATS_LO", rsy_regs_h_pkg::RSY_REG_READ_BEATS_LO, 0, 0, 0},
      '{"READ_BEATS_HI", rsy_regs_h_pkg::RSY_REG_READ_BEATS_HI, 0, 0, 0}
  };
  per_queue = '{
      '{"QCTRL", rsy_regs_h_pkg::RSY_QR_CTRL, 0, 0, 0},
      '{"QSTATUS", rsy_regs_h_pkg::RSY_QR_STATUS, rsy_regs_h_pkg::RSY_QSTATUS_RESET, 0, 0},
      '{"DESC_BASE_LO", rsy_regs_h_pkg::RSY_QR_DESC_BASE_LO, 0, rsy_regs_h_pkg::RSY_BASE_LO_MASK, 1},
      '{"DESC_BASE_HI", rsy_regs_h_pkg::RSY_QR_DESC_BASE_HI, 0, rsy_regs_h_pkg::RSY_BASE_HI_MASK, 1},
      '{"DESC_SIZE", rsy_regs_h_pkg::RSY_QR_DESC_SIZE, rsy_regs_h_pkg::RSY_DESC_SIZE_RESET, 0, 0},
      '{"DESC_TAIL", rsy_regs_h_pkg::RSY_QR_DESC_TAIL, 0, rsy_regs_h_pkg::RSY_DESC_PTR_MASK, 1},
      '{"DESC_HEAD", rsy_regs_h_pkg::RSY_QR_DESC_HEAD, 0, 0, 0},
      '{"QUANTUM", rsy_regs_h_pkg::RSY_QR_QUANTUM, rsy_regs_h_pkg::RSY_QUANTUM_RESET,
        rsy_regs_h_pkg::RSY_QUANTUM_MASK, 1},
      '{"CAND_BASE_LO", rsy_regs_h_pkg::RSY_QR_CAND_BASE_LO, 0, rsy_regs_h_pkg::RSY_BASE_LO_MASK, 1},
      '{"CAND_BASE_HI", rsy_regs_h_pkg::RSY_QR_CAND_BASE_HI, 0, rsy_regs_h_pkg::RSY_BASE_HI_MASK, 1},
      '{"CAND_SIZE", rsy_regs_h_pkg::RSY_QR_CAND_SIZE, rsy_regs_h_pkg::RSY_CAND_SIZE_RESET, 0, 0},
      '{"CAND_HEAD", rsy_regs_h_pkg::RSY_QR_CAND_HEAD, 0, 32'hffffffff, 1},
      '{"CAND_TAIL", rsy_regs_h_pkg::RSY_QR_CAND_TAIL, 0, 0, 0},
      '{"QUOTA_SPECTRUM", rsy_regs_h_pkg::RSY_QR_QUOTA_SPECTRUM, 0, rsy_regs_h_pkg::RSY_QUOTA_MASK, 1},
      '{"QUOTA_INTERVAL", rsy_regs_h_pkg::RSY_QR_QUOTA_INTERVAL, 0, rsy_regs_h_pkg::RSY_QUOTA_MASK, 1},
      '{"IRQ_STATUS", rsy_regs_h_pkg::RSY_QR_IRQ_STATUS, 0, 0, 0},
      '{"IRQ_ENABLE", rsy_regs_h_pkg::RSY_QR_IRQ_ENABLE, 0,
        rsy_regs_h_pkg::RSY_IRQ_DONE | rsy_regs_h_pkg::RSY_IRQ_ERROR
        | rsy_regs_h_pkg::RSY_IRQ_DRAINED | rsy_regs_h_pkg::RSY_IRQ_ABORT_DONE, 1},
      '{"JOBS", rsy_regs_h_pkg::RSY_QR_JOBS, 0, 0, 0},
      '{"BINS_LO", rsy_regs_h_pkg::RSY_QR_BINS_LO, 0, 0, 0},
      '{"BINS_HI", rsy_regs_h_pkg::RSY_QR_BINS_HI, 0, 0, 0},
      '{"RECORDS", rsy_regs_h_pkg::RSY_QR_RECORDS, 0, 0, 0},
      '{"DROP_SPECTRUM", rsy_regs_h_pkg::RSY_QR_DROP_SPECTRUM, 0, 0, 0},
      '{"DROP_INTERVAL", rsy_regs_h_pkg::RSY_QR_DROP_INTERVAL, 0, 0, 0},
      '{"READ_ERRORS", rsy_regs_h_pkg::RSY_QR_READ_ERRORS, 0, 0, 0},
      '{"WRITE_ERRORS", rsy_regs_h_pkg::RSY_QR_WRITE_ERRORS, 0, 0, 0}
  };
  begin
    longint unsigned spec_global[14] = '{'h000, 'h004, 'h008, 'h00c, 'h010, 'h014, 'h018, 'h01c,
                                         'h020, 'h024, 'h028, 'h02c, 'h030, 'h034};
    longint unsigned spec_queue[25] = '{'h00, 'h04, 'h08, 'h0c, 'h10, 'h14, 'h18, 'h1c, 'h20,
                                        'h24, 'h28, 'h2c, 'h30, 'h34, 'h38, 'h3c, 'h40, 'h44,
                                        'h48, 'h4c, 'h50, 'h54, 'h58, 'h5c, 'h60};
    foreach (globals[r]) header_equal({"RSY_REG_", globals[r].name}, globals[r].offset, spec_global[r]);
    foreach (per_queue[r]) header_equal({"RSY_QR_ offset of ", per_queue[r].name}, per_queue[r].offset,
                                        spec_queue[r]);
  end
  header_equal("RSY_QBLOCK_BASE", rsy_regs_h_pkg::RSY_QBLOCK_BASE, 'h100);
  header_equal("RSY_QBLOCK_STRIDE", rsy_regs_h_pkg::RSY_QBLOCK_STRIDE, 'h80);
  header_equal("RSY_QSTATUS_RESET", rsy_regs_h_pkg::RSY_QSTATUS_RESET, 2);
  header_equal("RSY_QUANTUM_RESET", rsy_regs_h_pkg::RSY_QUANTUM_RESET, 4096);
  header_equal("RSY_DESC_SIZE_RESET", rsy_regs_h_pkg::RSY_DESC_SIZE_RESET, 1);
  header_equal("RSY_CAND_SIZE_RESET", rsy_regs_h_pkg::RSY_CAND_SIZE_RESET, 2);
  header_equal("RSY_DESC_SIZE_MIN", rsy_regs_h_pkg::RSY_DESC_SIZE_MIN, 1);
  header_equal("RSY_DESC_SIZE_MAX", rsy_regs_h_pkg::RSY_DESC_SIZE_MAX, 15);
  header_equal("RSY_CAND_SIZE_MIN", rsy_regs_h_pkg::RSY_CAND_SIZE_MIN, 2);
  header_equal("RSY_CAND_SIZE_MAX", rsy_regs_h_pkg::RSY_CAND_SIZE_MAX, 24);
  header_equal("RSY_QCTRL_ENABLE", rsy_regs_h_pkg::RSY_QCTRL_ENABLE, 1 << RSY_QC_ENABLE);
  header_equal("RSY_QCTRL_DRAIN", rsy_regs_h_pkg::RSY_QCTRL_DRAIN, 2);
  header_equal("RSY_QCTRL_ABORT", rsy_regs_h_pkg::RSY_QCTRL_ABORT, 4);
  header_equal("RSY_QSTATUS_BUSY", rsy_regs_h_pkg::RSY_QSTATUS_BUSY, 1);
  header_equal("RSY_QSTATUS_IDLE", rsy_regs_h_pkg::RSY_QSTATUS_IDLE, 2);
  header_equal("RSY_QSTATUS_DRAINED", rsy_regs_h_pkg::RSY_QSTATUS_DRAINED, 4);
  header_equal("RSY_QSTATUS_ABORT_DONE", rsy_regs_h_pkg::RSY_QSTATUS_ABORT_DONE, 8);
  header_equal("RSY_QSTATUS_HALT_DESC", rsy_regs_h_pkg::RSY_QSTATUS_HALT_DESC, 16);
  header_equal("RSY_QSTATUS_HALT_COMPLETION", rsy_regs_h_pkg::RSY_QSTATUS_HALT_COMPLETION, 32);
  header_equal("RSY_IRQ_DONE", rsy_regs_h_pkg::RSY_IRQ_DONE, 1);
  header_equal("RSY_IRQ_ERROR", rsy_regs_h_pkg::RSY_IRQ_ERROR, 2);
  header_equal("RSY_IRQ_DRAINED", rsy_regs_h_pkg::RSY_IRQ_DRAINED, 4);
  header_equal("RSY_IRQ_ABORT_DONE", rsy_regs_h_pkg::RSY_IRQ_ABORT_DONE, 8);
  header_equal("RSY_STATUS_OK", rsy_regs_h_pkg::RSY_STATUS_OK, 0);
  header_equal("RSY_STATUS_INVALID", rsy_regs_h_pkg::RSY_STATUS_INVALID, 1);
  header_equal("RSY_STATUS_READ_ERROR", rsy_regs_h_pkg::RSY_STATUS_READ_ERROR, 2);
  header_equal("RSY_STATUS_WRITE_ERROR", rsy_regs_h_pkg::RSY_STATUS_WRITE_ERROR, 3);
  header_equal("RSY_STATUS_ABORTED", rsy_regs_h_pkg::RSY_STATUS_ABORTED, 4);
  header_equal("RSY_DESC_BYTES", rsy_regs_h_pkg::RSY_DESC_BYTES, 64);
  header_equal("RSY_REC_BYTES", rsy_regs_h_pkg::RSY_REC_BYTES, 16);

  // every register of every queue at the header's offsets: reset value, then access
  header_registers(globals, 0, "");
  for (int queue = 0; queue < QUEUES; queue++) begin
    header_registers(per_queue, rsy_regs_h_pkg::RSY_QBLOCK_BASE
                     + rsy_regs_h_pkg::RSY_QBLOCK_STRIDE * queue, $sformatf("queue %0d ", queue));
    begin
      bit [15:0] base = rsy_regs_h_pkg::RSY_QBLOCK_BASE + rsy_regs_h_pkg::RSY_QBLOCK_STRIDE * queue;
      host.apb.write(base + rsy_regs_h_pkg::RSY_QR_DESC_SIZE, rsy_regs_h_pkg::RSY_DESC_SIZE_MAX, slverr);
      require(!slverr, "RSY_DESC_SIZE_MAX refused");
      host.apb.write(base + rsy_regs_h_pkg::RSY_QR_DESC_SIZE, rsy_regs_h_pkg::RSY_DESC_SIZE_MAX + 1, slverr);
      require(slverr, "DESC_SIZE above RSY_DESC_SIZE_MAX taken");
      host.apb.write(base + rsy_regs_h_pkg::RSY_QR_DESC_SIZE, rsy_regs_h_pkg::RSY_DESC_SIZE_MIN - 1, slverr);
      require(slverr, "DESC_SIZE below RSY_DESC_SIZE_MIN taken");
      host.apb.write(base + rsy_regs_h_pkg::RSY_QR_DESC_SIZE, rsy_regs_h_pkg::RSY_DESC_SIZE_MIN, slverr);
      require(!slverr, "RSY_DESC_SIZE_MIN refused");
      host.apb.read_expect(base + rsy_regs_h_pkg::RSY_QR_DESC_SIZE,
                           rsy_regs_h_pkg::RSY_DESC_SIZE_MIN & rsy_regs_h_pkg::RSY_DESC_SIZE_MASK,
                           "DESC_SIZE at its minimum");
      host.apb.write(base + rsy_regs_h_pkg::RSY_QR_CAND_SIZE, rsy_regs_h_pkg::RSY_CAND_SIZE_MAX, slverr);
      require(!slverr, "RSY_CAND_SIZE_MAX refused");
      host.apb.write(base + rsy_regs_h_pkg::RSY_QR_CAND_SIZE, rsy_regs_h_pkg::RSY_CAND_SIZE_MAX + 1, slverr);
      require(slverr, "CAND_SIZE above RSY_CAND_SIZE_MAX taken");
      host.apb.write(base + rsy_regs_h_pkg::RSY_QR_CAND_SIZE, rsy_regs_h_pkg::RSY_CAND_SIZE_MIN - 1, slverr);
      require(slverr, "CAND_SIZE below RSY_CAND_SIZE_MIN taken");
      host.apb.write(base + rsy_regs_h_pkg::RSY_QR_CAND_SIZE, rsy_regs_h_pkg::RSY_CAND_SIZE_MIN, slverr);
      require(!slverr, "RSY_CAND_SIZE_MIN refused");
      host.apb.read_expect(base + rsy_regs_h_pkg::RSY_QR_CAND_SIZE,
                           rsy_regs_h_pkg::RSY_CAND_SIZE_MIN & rsy_regs_h_pkg::RSY_CAND_SIZE_MASK,
                           "CAND_SIZE at its minimum");

      // control and status bits by their header names
      host.apb.write_ok(base + rsy_regs_h_pkg::RSY_QR_IRQ_ENABLE, rsy_regs_h_pkg::RSY_IRQ_DRAINED);
      host.apb.write_ok(base + rsy_regs_h_pkg::RSY_QR_CTRL, rsy_regs_h_pkg::RSY_QCTRL_DRAIN);
      host.apb.read_expect(base + rsy_regs_h_pkg::RSY_QR_CTRL, rsy_regs_h_pkg::RSY_QCTRL_DRAIN,
                           "QCTRL with DRAIN");
      repeat (10) @(posedge clk);
      host.apb.read_ok(base + rsy_regs_h_pkg::RSY_QR_STATUS, data);
      require((data & rsy_regs_h_pkg::RSY_QSTATUS_DRAINED) != 0
              && (data & rsy_regs_h_pkg::RSY_QSTATUS_IDLE) != 0,
              $sformatf("queue %0d QSTATUS 0x%0h with DRAIN", queue, data));
      host.apb.read_expect(base + rsy_regs_h_pkg::RSY_QR_IRQ_STATUS, rsy_regs_h_pkg::RSY_IRQ_DRAINED,
                           "IRQ_STATUS after DRAIN");
      require(irq[queue] === 1'b1, $sformatf("irq[%0d] low with DRAINED enabled", queue));
      host.apb.read_expect(rsy_regs_h_pkg::RSY_REG_IRQ_SUMMARY, 1 << queue, "IRQ_SUMMARY");
      host.apb.write_ok(base + rsy_regs_h_pkg::RSY_QR_IRQ_STATUS, rsy_regs_h_pkg::RSY_IRQ_DRAINED);
      host.apb.write_ok(base + rsy_regs_h_pkg::RSY_QR_IRQ_ENABLE, rsy_regs_h_pkg::RSY_IRQ_ABORT_DONE);
      host.apb.write_ok(base + rsy_regs_h_pkg::RSY_QR_CTRL, rsy_regs_h_pkg::RSY_QCTRL_ABORT);
      host.apb.read_expect(base + rsy_regs_h_pkg::RSY_QR_CTRL, 0, "QCTRL after ABORT");
      repeat (10) @(posedge clk);
      host.apb.read_ok(base + rsy_regs_h_pkg::RSY_QR_STATUS, data);
      require((data & rsy_regs_h_pkg::RSY_QSTATUS_ABORT_DONE) != 0
              && (data & rsy_regs_h_pkg::RSY_QSTATUS_DRAINED) == 0,
              $sformatf("queue %0d QSTATUS 0x%0h after ABORT", queue, data));
      host.apb.read_expect(base + rsy_regs_h_pkg::RSY_QR_IRQ_STATUS,
                           rsy_regs_h_pkg::RSY_IRQ_ABORT_DONE, "IRQ_STATUS after ABORT");
      host.apb.write_ok(base + rsy_regs_h_pkg::RSY_QR_IRQ_STATUS, rsy_regs_h_pkg::RSY_IRQ_ABORT_DONE);
      host.apb.write_ok(base + rsy_regs_h_pkg::RSY_QR_IRQ_ENABLE, 0);
      repeat (2) @(posedge clk);
      require(irq[queue] === 1'b0, $sformatf("irq[%0d] high after clearing", queue));
    end
  end

  // one job with the descriptor built and the completion and records read by the header
  host.setup_queue(0, 4, 14, 4096, 4096);
  job = make_job(0, 32 * BINS_PER_BEAT, ORDINARY, 1);
  host.post(job, 0);
  require(job.accepted.size() > 0, "header job has no records");
  slot = host.queues[0].desc_base;
  foreach (words[i]) words[i] = 0;
  words[rsy_regs_h_pkg::RSY_DW_ADDR_LO] = job.spectrum_address[31:0];
  words[rsy_regs_h_pkg::RSY_DW_ADDR_HI] = job.spectrum_address[39:32] & rsy_regs_h_pkg::RSY_DESC_ADDR_HI_MASK;
  words[rsy_regs_h_pkg::RSY_DW_NBINS] = job.nbins & rsy_regs_h_pkg::RSY_DESC_NBINS_MASK;
  words[rsy_regs_h_pkg::RSY_DW_WINDOW] = job.window & rsy_regs_h_pkg::RSY_DESC_WINDOW_MASK;
  words[rsy_regs_h_pkg::RSY_DW_BEAM_DM] = ((job.beam << rsy_regs_h_pkg::RSY_BEAM_SHIFT) & rsy_regs_h_pkg::RSY_BEAM_MASK)
      | ((job.dm << rsy_regs_h_pkg::RSY_DM_SHIFT) & rsy_regs_h_pkg::RSY_DM_MASK);
  words[rsy_regs_h_pkg::RSY_DW_TAG] = job.tag;
  for (int l = 0; l < LEVELS; l++)
    words[rsy_regs_h_pkg::RSY_DW_THRESH + l] = job.thresh[l] & rsy_regs_h_pkg::RSY_THRESH_MASK;
  foreach (words[i]) host.memory.write32(slot + 4 * i, words[i]);
  host.ring(0);
  host.enable(0);
  while (u_hbm.completion_responses[0] == 0) @(posedge clk);
  host.idle(20);
  foreach (words[i]) words[i] = host.memory.read32(slot + 4 * i);
  require((words[rsy_regs_h_pkg::RSY_CW_STATUS] & rsy_regs_h_pkg::RSY_COMPLETION_STATUS_MASK)
          == rsy_regs_h_pkg::RSY_STATUS_OK
          && (words[rsy_regs_h_pkg::RSY_CW_STATUS] & rsy_regs_h_pkg::RSY_COMPLETION_DONE) != 0,
          $sformatf("completion status word 0x%08h", words[rsy_regs_h_pkg::RSY_CW_STATUS]));
  require(words[rsy_regs_h_pkg::RSY_CW_TAG] == job.tag
          && words[rsy_regs_h_pkg::RSY_CW_FIRST] == 0
          && words[rsy_regs_h_pkg::RSY_CW_RECORDS] == job.accepted.size()
          && words[rsy_regs_h_pkg::RSY_CW_DROP_SPECTRUM] == job.dropped
          && words[rsy_regs_h_pkg::RSY_CW_DROP_INTERVAL] == 0
          && words[rsy_regs_h_pkg::RSY_CW_BINS] == job.nbins,
          "completion words read by the header's indices");
  foreach (job.accepted[r]) begin
    bit [31:0] bin_word;
    bit [31:0] sum_word;
    bit [31:0] beam_word;
    bit [31:0] queue_word;
    cand_address = host.queues[0].cand_base + rsy_regs_h_pkg::RSY_REC_BYTES * r;
    bin_word = host.memory.read32(cand_address + 4 * rsy_regs_h_pkg::RSY_RW_BIN);
    sum_word = host.memory.read32(cand_address + 4 * rsy_regs_h_pkg::RSY_RW_SUM);
    beam_word = host.memory.read32(cand_address + 4 * rsy_regs_h_pkg::RSY_RW_BEAM_DM);
    queue_word = host.memory.read32(cand_address + 4 * rsy_regs_h_pkg::RSY_RW_QUEUE_LEVEL);
    if ((bin_word & rsy_regs_h_pkg::RSY_REC_BIN_MASK) != job.accepted[r].bin
        || (sum_word & rsy_regs_h_pkg::RSY_REC_SUM_MASK) != job.accepted[r].sum
        || (beam_word & rsy_regs_h_pkg::RSY_BEAM_MASK) >> rsy_regs_h_pkg::RSY_BEAM_SHIFT != job.beam
        || (beam_word & rsy_regs_h_pkg::RSY_DM_MASK) >> rsy_regs_h_pkg::RSY_DM_SHIFT != job.dm
        || (queue_word & rsy_regs_h_pkg::RSY_REC_QUEUE_MASK) >> rsy_regs_h_pkg::RSY_REC_QUEUE_SHIFT != 0
        || (queue_word & rsy_regs_h_pkg::RSY_REC_LEVEL_MASK) >> rsy_regs_h_pkg::RSY_REC_LEVEL_SHIFT
           != job.accepted[r].level) begin
      fail($sformatf("record %0d read by the header's fields: 0x%08h 0x%08h 0x%08h 0x%08h", r,
                     bin_word, sum_word, beam_word, queue_word));
      break;
    end
  end
  serve_until_done();
  queue_closing();
endtask

// 22. a flooding queue with a quarter of the other's quantum that posts each job only after the
// previous completion
localparam int unsigned REVIEW_FLOODER = 0;
localparam int unsigned REVIEW_BACKLOGGED = 1;

task automatic review_rates(bit flood, int unsigned nbins, int unsigned backlog,
                           longint unsigned window, output real rate);
  bit feeding = 1;
  bit measured = 0;
  int unsigned completed_before = host.completed.size();
  int unsigned backlog_dispatched = 0;
  int unsigned flood_dispatched = 0;
  longint unsigned charged = 0;
  longint unsigned backlog_charged = 0;
  longint unsigned flood_bins = 0;
  int unsigned jobs = 0;
  string label = flood ? "flooding" : "ordinary";

  // both runs use the same rings, quanta and quotas, only the flooder's thresholds and W differ
  move_rings(REVIEW_FLOODER, 7, 15, nbins / 4, nbins * LEVELS);
  move_rings(REVIEW_BACKLOGGED, 9, 13, nbins, 1024);
  for (int j = 0; j < backlog; j++) host.post(make_job(REVIEW_BACKLOGGED, nbins, ORDINARY), 0);
  host.ring(REVIEW_BACKLOGGED);
  clear_monitors();
  host.enable(REVIEW_BACKLOGGED);
  host.enable(REVIEW_FLOODER);

  fork
    begin
      while (dispatch_count(REVIEW_FLOODER) == 0 || dispatch_count(REVIEW_BACKLOGGED) == 0)
        @(posedge clk);
      count_bins = 1;
      repeat (window) @(posedge clk);
      count_bins = 0;
      backlog_dispatched = dispatch_count(REVIEW_BACKLOGGED);
      flood_dispatched = dispatch_count(REVIEW_FLOODER);
      flood_bins = queue_bins[REVIEW_FLOODER];
      measured = 1;
      feeding = 0;
    end
    begin
      served_apart[REVIEW_FLOODER] = 1;
      while (feeding) begin
        rsy_job job = make_job(REVIEW_FLOODER, nbins, flood ? FLOOD : ORDINARY);
        host.post(job);
        while (!job.done) begin
          host.idle(SERVICE_POLL);
          serve(REVIEW_FLOODER);
        end
      end
      served_apart[REVIEW_FLOODER] = 0;
    end
    serve_until_done(8'(1 << REVIEW_BACKLOGGED));
  join
  serve_until_done();
  require(measured, "the measurement window did not close");
  require(backlog_dispatched < backlog,
          $sformatf("%0s run: the backlogged queue ran out of jobs inside the window", label));

  for (int i = completed_before; i < host.completed.size(); i++)
    if (host.completed[i].queue == REVIEW_FLOODER) begin
      charged += host.completed[i].completion[RSY_CW_CHARGE];
      jobs++;
    end else begin
      backlog_charged += host.completed[i].completion[RSY_CW_CHARGE];
    end
  if (flood)
    require(charged > 0, "no flooding job was charged for credit, so the drain was never outrun");
  require(flood_dispatched >= 4,
          $sformatf("%0s run: the flooding queue was dispatched %0d times in the window", label,
                    flood_dispatched));
  rate = real'(queue_bins[REVIEW_BACKLOGGED]) / real'(window);
  $display("%0s: %0s run, queue %0d issued %0d bins and queue %0d issued %0d bins in %0d cycles",
           test_name, label, REVIEW_BACKLOGGED, queue_bins[REVIEW_BACKLOGGED], REVIEW_FLOODER,
           flood_bins, window);
  $display("%0s: %0s run, queue %0d dispatched %0d times in the window, %0d jobs charged %0d cycles for credit",
           test_name, label, REVIEW_FLOODER, flood_dispatched, jobs, charged);
  $display("%0s: %0s run, the jobs of queue %0d were charged %0d cycles for credit", test_name,
           label, REVIEW_BACKLOGGED, backlog_charged);
  host.enable(REVIEW_FLOODER, 0);
  host.enable(REVIEW_BACKLOGGED, 0);
endtask

task automatic test_isolation_review();
  int unsigned nbins = 1024;
  longint unsigned window = 256 * nbins;
  int unsigned window_spectra;
  real base;
  real loaded;
  real cut = 100.0;
  if ($value$plusargs("ISOLATION_WINDOW=%d", window_spectra)) window = window_spectra * nbins;
  begin_queue_test(3000000);
  review_rates(0, nbins, 280, window, base);
  review_rates(1, nbins, 280, window, loaded);
  queue_closing();
  if (base <= 0.0) begin
    fail("the backlogged queue issued nothing in the ordinary run");
  end else begin
    cut = 100.0 * (base - loaded) / base;
    $display("%0s: queue %0d %0.4f bins per cycle, %0.4f with the flood, cut %0.2f%%", test_name,
             REVIEW_BACKLOGGED, base, loaded, cut);
  end
  $display("ISOLATION_REVIEW %0s %0.2f", build_name, cut);
  if (cut >= ISOLATION_LIMIT)
    fail($sformatf("the backlogged queue lost %0.2f%% of its bins per cycle to the flooding queue",
                   cut));
endtask

// completion responses held back in the memory

int hold_queue = -1;
bit hold_set = 0;
bit hold_missed = 0;
longint unsigned hold_address;
longint unsigned hold_cycle;

function automatic bit in_desc_ring(int unsigned queue, longint unsigned address);
  rsy_queue_state state = host.queues[queue];
  return state.configured && address >= state.desc_base
      && address < state.desc_base + RSY_DESC_BYTES * (64'd1 << state.desc_size_log2);
endfunction

// the memory has no hold of its own. A response is queued on the edge of its last W beat with a
// ready cycle at least one ahead, so moving that cycle out on the next falling edge keeps it
// from being offered until the release.
always @(negedge clk) begin
  if (hold_queue >= 0 && !hold_set) begin
    foreach (u_hbm.responses[i]) begin
      if (!hold_set && u_hbm.responses[i].id == hold_queue
          && in_desc_ring(hold_queue, u_hbm.responses[i].address)) begin
        if (u_hbm.b_current == i) begin
          hold_missed = 1;
        end else begin
          u_hbm.responses[i].ready_cycle = '1;
          hold_address = u_hbm.responses[i].address;
          hold_cycle = cycles;
          hold_set = 1;
        end
      end
    end
  end
end

function automatic void release_hold();
  foreach (u_hbm.responses[i])
    if (hold_set && u_hbm.responses[i].id == hold_queue
        && u_hbm.responses[i].address == hold_address)
      u_hbm.responses[i].ready_cycle = u_hbm.cycle;
  hold_queue = -1;
  hold_set = 0;
endfunction

// the completion was written before the abort, so every record stands whichever status it gives
function automatic int unsigned settled_status(rsy_job job, string what);
  int unsigned status = job.completion[RSY_CW_STATUS] & 7;
  if (!job.done) begin
    fail($sformatf("%0s: the job has not completed", what));
    return 7;
  end
  if (status != RSY_ST_OK && status != RSY_ST_ABORTED)
    fail($sformatf("%0s: status %0d", what, status));
  if (job.completion[RSY_CW_RECORDS] != job.accepted.size()
      || job.completion[RSY_CW_BINS] != job.nbins)
    fail($sformatf("%0s: status %0d with %0d records and %0d bins, the job wrote %0d and issued %0d",
                   what, status, job.completion[RSY_CW_RECORDS], job.completion[RSY_CW_BINS],
                   job.accepted.size(), job.nbins));
  return status;
endfunction

// 23. abort while the job's completion write is outstanding
task automatic test_abort_completion_outstanding();
  localparam int unsigned Q = 0;
  localparam int unsigned OTHER = 1;
  localparam int unsigned HOLD_CYCLES = 1500;
  localparam int unsigned TRIALS = 10;
  rsy_job job;
  rsy_job long_job;
  longint unsigned abort_cycle;
  longint unsigned released;
  longint unsigned done_cycle;
  longint unsigned limit;
  bit [31:0] value;
  int unsigned other_slot = 2;
  longint unsigned other_bins;
  int unsigned status;
  int unsigned outcomes[8];
  int unsigned outstanding_at_abort = 0;
  begin_queue_test(1500000);
  foreach (outcomes[i]) outcomes[i] = 0;
  u_hbm.set_quick();
  host.setup_queue(Q, 6, 14, 4096, 4096);
  host.setup_queue(OTHER, 6, 14, 4096, 4096);

  // a: the completion response held while the abort lands
  progress("abort with the completion response held");
  job = make_job(Q, 16 * BINS_PER_BEAT, ORDINARY, 1);
  job.allowed_status = (1 << RSY_ST_OK) | (1 << RSY_ST_ABORTED);
  host.post(job);
  require(job.accepted.size() > 0, "the held job has no records");
  long_job = make_job(OTHER, 256 * BINS_PER_BEAT, ORDINARY, 1);
  host.post(long_job);
  host.post(make_job(OTHER, 32 * BINS_PER_BEAT, ORDINARY, 1));
  hold_missed = 0;
  hold_queue = Q;
  host.enable(Q);
  while (dispatch_count(Q) == 0) @(posedge clk);
  host.enable(OTHER);
  limit = cycles + 50000;
  while (!hold_set && !hold_missed && cycles < limit) @(posedge clk);
  require(hold_set && !hold_missed, "the completion response was not caught before it was offered");
  foreach (dispatches[i]) if (dispatches[i].tag == long_job.tag) other_slot = dispatches[i].slot;
  require(other_slot < 2, "the other queue's long job was not dispatched before the hold");
  other_bins = other_slot < 2 ? slot_bins[other_slot] : 0;
  require(other_bins < long_job.nbins,
          $sformatf("the other queue's job had issued %0d of %0d bins at the hold", other_bins,
                    long_job.nbins));
  repeat (20) @(posedge clk);
  require(completion_writes[Q].size() == 1,
          $sformatf("%0d completion writes of the queue at the hold", completion_writes[Q].size()));
  abort_queue(Q, abort_cycle);
  host.idle(HOLD_CYCLES);
  read_status(Q, value);
  require(!value[RSY_QS_ABORT_DONE] && value[RSY_QS_BUSY] && !value[RSY_QS_IDLE],
          $sformatf("QSTATUS 0x%0h with the completion response held", value));
  host.apb.read_expect(queue_register(Q, RSY_QR_DESC_HEAD), 0,
                       "DESC_HEAD with the completion response held");
  host.apb.read_expect(queue_register(Q, RSY_QR_CAND_TAIL), 0,
                       "CAND_TAIL with the completion response held");
  require(other_slot < 2 && slot_bins[other_slot] > other_bins,
          $sformatf("the other job slot issued no bin in %0d cycles of the hold", HOLD_CYCLES));
  $display("%0s: the other job slot issued %0d bins while the completion response was held",
           test_name, other_slot < 2 ? slot_bins[other_slot] - other_bins : 0);
  release_hold();
  released = cycles;
  wait_status(Q, RSY_QS_ABORT_DONE, 1, 500, "abort done after the completion response");
  done_cycle = cycles;
  host.apb.read_ok(queue_register(Q, RSY_QR_IRQ_STATUS), value);
  require(value[RSY_QI_ABORT_DONE], $sformatf("IRQ_STATUS 0x%0h without ABORT_DONE", value));
  host.apb.write_ok(queue_register(Q, RSY_QR_IRQ_STATUS), 1 << RSY_QI_ABORT_DONE);
  serve(Q);
  status = settled_status(job, "job aborted with its completion response held");
  outcomes[status]++;
  host.idle(100);
  no_writes_since(Q, released, "after the held response was released");
  require(completion_writes[Q].size() == 1,
          $sformatf("%0d completion writes for one job", completion_writes[Q].size()));
  $display("%0s: held response, status %0d, abort done %0d cycles after the release", test_name,
           status, done_cycle - released);

  // b: the abort timed on the completion's AW, with the memory's own response delay
  progress("abort timed on the completion write");
  for (int trial = 0; trial < TRIALS; trial++) begin
    int unsigned writes = completion_writes[Q].size();
    int unsigned responses;
    reenable(Q);
    job = make_job(Q, 8 * BINS_PER_BEAT, ORDINARY, 1);
    job.allowed_status = (1 << RSY_ST_OK) | (1 << RSY_ST_ABORTED);
    host.post(job);
    if (trial % 2 == 0) host.post(make_job(OTHER, 32 * BINS_PER_BEAT, ORDINARY));
    limit = cycles + 20000;
    while (completion_writes[Q].size() == writes && cycles < limit) @(posedge clk);
    require(completion_writes[Q].size() == writes + 1, "no completion write of the queue");
    responses = u_hbm.completion_responses[Q];
    repeat (trial % 5) @(posedge clk);
    abort_queue(Q, abort_cycle);
    if (u_hbm.completion_responses[Q] == responses) outstanding_at_abort++;
    wait_status(Q, RSY_QS_ABORT_DONE, 1, 2000, "abort done after a timed abort");
    done_cycle = cycles;
    while (!job.done && cycles < done_cycle + 2000) serve_all();
    status = settled_status(job, $sformatf("trial %0d", trial));
    outcomes[status]++;
    host.idle(50);
    no_writes_since(Q, done_cycle, "after abort done");
    require(completion_writes[Q].size() == writes + 1,
            $sformatf("trial %0d: %0d completion writes for one job", trial,
                      completion_writes[Q].size() - writes));
  end
  $display("%0s: %0d of %0d timed aborts landed with the completion response outstanding",
           test_name, outstanding_at_abort, TRIALS);
  $display("%0s: outcomes OK %0d, ABORTED %0d", test_name, outcomes[RSY_ST_OK],
           outcomes[RSY_ST_ABORTED]);
  require(outstanding_at_abort > 0, "no timed abort landed before the completion response");

  // both queues run normally afterwards
  reenable(Q);
  host.post(make_job(Q, 32 * BINS_PER_BEAT, ORDINARY));
  host.post(make_job(OTHER, 32 * BINS_PER_BEAT, ORDINARY));
  serve_until_done();
  queue_closing();
endtask

// 24. INTERVAL rewritten twice in mid-run, the second time to 0
longint unsigned rewrite_start[3];
int unsigned rewrite_length[3];
localparam longint SEGMENT_SPAN = 64'd1000000000;

// interval of a cycle counted from the latest INTERVAL write, or -1 with no limit
function automatic longint rewrite_window(longint unsigned cycle, int delta);
  longint moment = longint'(cycle) + delta;
  for (int s = 2; s >= 0; s--)
    if (moment >= longint'(rewrite_start[s])) begin
      if (rewrite_length[s] == 0) return -1;
      return s * SEGMENT_SPAN + (moment - longint'(rewrite_start[s])) / rewrite_length[s];
    end
  return -1;
endfunction

// every interval accepts at most the quota and drops only once the quota is used. With carry
// the count is kept across a write to INTERVAL instead of cleared.
function automatic bit rewrite_fits(int unsigned queue, int unsigned quota, int delta, bit carry);
  int unsigned index = 0;
  longint window = -2;
  int unsigned count = 0;
  foreach (hits[i]) begin
    longint slot_window;
    if (hits[i].queue != queue) continue;
    if (index >= interval_flags[queue].size()) break;
    slot_window = rewrite_window(hits[i].cycle, delta);
    if (slot_window != window) begin
      if (!(carry && slot_window >= 0 && window >= 0 && slot_window / SEGMENT_SPAN != window / SEGMENT_SPAN))
        count = 0;
      window = slot_window;
    end
    if (!spectrum_drop_flags[queue][index]) begin
      if (slot_window < 0) begin
        if (!interval_flags[queue][index]) return 0;
      end else if (interval_flags[queue][index]) begin
        if (count >= quota) return 0;
        count++;
      end else if (count < quota) begin
        return 0;
      end
    end
    index++;
  end
  return 1;
endfunction

function automatic int rewrite_delta(int unsigned quota[2], bit carry);
  for (int delta = -8; delta <= 24; delta++) begin
    bit holds = 1;
    for (int q = 0; q < 2; q++) if (!rewrite_fits(q, quota[q], delta, carry)) holds = 0;
    if (holds) return delta;
  end
  return -1000;
endfunction

task automatic test_interval_rewrite();
  int unsigned interval_quota[2] = '{10, 6};
  int unsigned candidates[2] = '{0, 0};
  int unsigned total = 0;
  int delta;
  rsy_job jobs[$];
  begin_queue_test(1000000);
  rewrite_length = '{256, 96, 0};
  host.setup_queue(0, 6, 12, 1024, 60);
  host.setup_queue(1, 6, 12, 1024, 4096);
  foreach (interval_quota[q]) begin
    host.apb.write_ok(queue_register(q, RSY_QR_QUOTA_INTERVAL), interval_quota[q]);
    interval_mode[q] = 1;
  end
  for (int j = 0; j < 8; j++) begin
    rsy_job job = make_job(j % 2, 48 * BINS_PER_BEAT, ORDINARY, 1);
    int unsigned thresh[];
    noise_thresholds(1, thresh);
    job.thresh = thresh;
    job.window = 2;
    host.post(job, 0);
    candidates[j%2] += job.candidates.size();
    jobs.push_back(job);
  end
  total = candidates[0] + candidates[1];
  log_hits = 1;
  host.apb.write_ok(RSY_REG_INTERVAL, rewrite_length[0]);
  rewrite_start[0] = cycles;
  rewrite_start[1] = '1;
  rewrite_start[2] = '1;
  host.ring(0);
  host.ring(1);
  host.enable(0);
  host.enable(1);
  fork
    serve_until_done();
    begin
      while (hits.size() < total / 3 && !host.all_done()) @(posedge clk);
      host.apb.write_ok(RSY_REG_INTERVAL, rewrite_length[1]);
      rewrite_start[1] = cycles;
      while (hits.size() < 2 * total / 3 && !host.all_done()) @(posedge clk);
      host.apb.write_ok(RSY_REG_INTERVAL, rewrite_length[2]);
      rewrite_start[2] = cycles;
    end
  join
  log_hits = 0;
  queue_closing();

  // the peak stream of each queue must be the model's candidates in order
  for (int q = 0; q < 2; q++) begin
    int unsigned seen = 0;
    int unsigned earlier = 0;
    int unsigned between = 0;
    foreach (hits[i])
      if (hits[i].queue == q) begin
        seen++;
        if (hits[i].cycle < rewrite_start[1]) earlier++;
        else if (hits[i].cycle < rewrite_start[2]) between++;
      end
    require(seen == interval_flags[q].size() && seen == candidates[q],
            $sformatf("queue %0d: %0d candidates left the peak units, the model gives %0d", q,
                      seen, candidates[q]));
    require(earlier > 2 * interval_quota[q] && between > 2 * interval_quota[q],
            $sformatf("queue %0d: %0d candidates before the rewrite and %0d between the writes", q,
                      earlier, between));
  end

  // counters: every candidate was accepted or dropped for exactly one reason
  for (int q = 0; q < 2; q++) begin
    bit [31:0] records;
    bit [31:0] drop_spectrum;
    bit [31:0] drop_interval;
    host.apb.read_ok(queue_register(q, RSY_QR_RECORDS), records);
    host.apb.read_ok(queue_register(q, RSY_QR_DROP_SPECTRUM), drop_spectrum);
    host.apb.read_ok(queue_register(q, RSY_QR_DROP_INTERVAL), drop_interval);
    require(records + drop_spectrum + drop_interval == candidates[q],
            $sformatf("queue %0d: %0d records, %0d spectrum drops and %0d interval drops for %0d candidates",
                      q, records, drop_spectrum, drop_interval, candidates[q]));
    $display("%0s: queue %0d, %0d candidates, %0d records, %0d spectrum drops, %0d interval drops",
             test_name, q, candidates[q], records, drop_spectrum, drop_interval);
  end

  // intervals measured from each write
  delta = rewrite_delta(interval_quota, 0);
  if (delta == -1000) begin
    int carried = rewrite_delta(interval_quota, 1);
    if (carried != -1000)
      fail($sformatf("%0s: the intervals fit only if the count is kept across an INTERVAL write (filter %0d cycles after the peak outputs)",
                     test_name, carried));
    else fail($sformatf("%0s: no filter latency fits every interval to its quota", test_name));
  end else begin
    $display("%0s: accepted and dropped records fit the intervals with the filter %0d cycles after the peak outputs",
             test_name, delta);
    for (int q = 0; q < 2; q++) begin
      int unsigned index = 0;
      longint window = -2;
      int unsigned count = 0;
      int unsigned windows[3] = '{0, 0, 0};
      int unsigned full[3] = '{0, 0, 0};
      int unsigned drops[3] = '{0, 0, 0};
      foreach (hits[i]) begin
        longint slot_window;
        int segment;
        if (hits[i].queue != q || index >= interval_flags[q].size()) continue;
        slot_window = rewrite_window(hits[i].cycle, delta);
        segment = slot_window < 0 ? 2 : int'(slot_window / SEGMENT_SPAN);
        if (slot_window != window) begin
          window = slot_window;
          windows[segment]++;
          count = 0;
        end
        if (interval_flags[q][index]) begin
          count++;
          if (count == interval_quota[q] && slot_window >= 0) full[segment]++;
        end else if (!spectrum_drop_flags[q][index]) begin
          drops[segment]++;
        end
        index++;
      end
      for (int s = 0; s < 3; s++)
        $display("%0s: queue %0d, INTERVAL %0d: candidates in %0d intervals, %0d filled the quota, %0d interval drops",
                 test_name, q, rewrite_length[s], windows[s], full[s], drops[s]);
      require(drops[0] > 0 && drops[1] > 0 && full[1] > 0,
              $sformatf("queue %0d: stimulus gave %0d and %0d interval drops around the rewrite",
                        q, drops[0], drops[1]));
    end
  end
endtask

// 25. a queue whose spectrum needs many visits, then the largest quantum, then the first again
function automatic int first_dispatch(int unsigned queue, int unsigned from);
  for (int i = from; i < dispatches.size(); i++) if (dispatches[i].queue == queue) return i;
  return -1;
endfunction

function automatic int unsigned dispatches_between(int unsigned queue, longint unsigned from,
                                                   longint unsigned last);
  int unsigned count = 0;
  foreach (dispatches[i])
    if (dispatches[i].queue == queue && dispatches[i].cycle > from && dispatches[i].cycle < last)
      count++;
  return count;
endfunction

bit backlog_feeding = 0;

task automatic keep_backlogged(int unsigned queue, int unsigned nbins, int unsigned depth);
  while (backlog_feeding) begin
    if (host.queues[queue].pending.size() < depth) host.post(make_job(queue, nbins, QUIET));
    else @(posedge clk);
  end
endtask

// the slow queue's dispatch after its descriptor arrives, and the gaps between its dispatches
task automatic check_slow_gaps(int unsigned slow, int unsigned other, int unsigned arrivals,
                               int unsigned from, int unsigned visits, string label);
  int first = first_dispatch(slow, from);
  int previous;
  int unsigned gap;
  string gaps = "";
  if (first < 0 || desc_returns[slow].size() <= arrivals) begin
    fail($sformatf("%0s: %0s, the slow queue was not dispatched", test_name, label));
    return;
  end
  gap = dispatches_between(other, desc_returns[slow][arrivals], dispatches[first].cycle);
  $display("%0s: %0s, %0d dispatches of queue %0d before the first of queue %0d", test_name, label,
           gap, other, slow);
  if (gap + 1 < visits || gap > visits + 1)
    fail($sformatf("%0s: %0s, queue %0d waited %0d dispatches of queue %0d, it needs %0d visits",
                   test_name, label, slow, gap, other, visits));
  previous = first;
  for (int i = first + 1; i < dispatches.size(); i++) begin
    if (dispatches[i].queue != slow) continue;
    gap = dispatches_between(other, dispatches[previous].cycle, dispatches[i].cycle);
    gaps = {gaps, $sformatf(" %0d", gap)};
    if (gap + 1 < visits || gap > visits + 1)
      fail($sformatf("%0s: %0s, %0d dispatches of queue %0d between dispatches %0d and %0d of queue %0d",
                     test_name, label, gap, other, previous, i, slow));
    previous = i;
  end
  if (gaps != "")
    $display("%0s: %0s, dispatches of queue %0d between later ones of queue %0d:%0s", test_name,
             label, other, slow, gaps);
endtask

task automatic test_deficit_saturation();
  localparam int unsigned SLOW = 0;
  localparam int unsigned OTHER = 1;
  localparam int unsigned VISITS = 15;
  int unsigned small_quantum = 256;
  int unsigned slow_bins = VISITS * small_quantum;
  int unsigned other_bins = 1024;
  int unsigned largest_quantum = (1 << 24) - 1;
  int unsigned quantum[QUEUES];
  int unsigned equal[QUEUES];
  bit [7:0] pair = '0;
  int unsigned arrivals;
  int unsigned mark;
  int first;
  real worst;
  begin_queue_test(1500000);
  u_hbm.set_quick();
  foreach (quantum[q]) begin
    quantum[q] = 0;
    equal[q] = 0;
  end
  quantum[SLOW] = small_quantum;
  quantum[OTHER] = other_bins;
  equal[SLOW] = 1;
  equal[OTHER] = 1;
  pair[SLOW] = 1;
  pair[OTHER] = 1;
  host.setup_queue(SLOW, 6, 4, small_quantum, 0);
  host.setup_queue(OTHER, 7, 4, other_bins, 0);
  host.enable(SLOW);
  host.enable(OTHER);
  backlog_feeding = 1;
  fork
    keep_backlogged(OTHER, other_bins, 24);
  join_none
  while (dispatch_count(OTHER) < 4) serve_all();

  // a: fifteen visits pay for each spectrum
  progress("slow queue backlogged");
  arrivals = desc_returns[SLOW].size();
  mark = dispatches.size();
  for (int j = 0; j < 6; j++) host.post(make_job(SLOW, slow_bins, QUIET), 0);
  host.ring(SLOW);
  while (dispatch_count(SLOW, mark) < 6) serve_all();
  check_slow_gaps(SLOW, OTHER, arrivals, mark, VISITS, "quantum 256");
  first = first_dispatch(SLOW, mark);
  while (dispatches.size() < first + FAIRNESS_WINDOW) serve_all();
  worst = dispatch_shares(first, quantum, pair, "quantum 256");

  // b: the largest quantum on spectra of the other queue's size
  progress("largest quantum");
  while (host.queues[SLOW].pending.size() > 0) serve_all();
  mark = dispatches.size();
  while (dispatch_count(OTHER, mark) < 3) serve_all();
  host.apb.write_ok(queue_register(SLOW, RSY_QR_QUANTUM), largest_quantum);
  host.apb.read_expect(queue_register(SLOW, RSY_QR_QUANTUM), largest_quantum, "QUANTUM");
  mark = dispatches.size();
  for (int j = 0; j < 40; j++) host.post(make_job(SLOW, other_bins, QUIET), 0);
  host.ring(SLOW);
  while (dispatch_count(SLOW, mark) < 40) serve_all();
  first = first_dispatch(SLOW, mark);
  check_wait_bound(first, pair, "largest quantum");
  begin
    int unsigned slow_count = dispatch_count(SLOW, first);
    int unsigned other_count = 0;
    int last = first;
    for (int i = first; i < dispatches.size(); i++) if (dispatches[i].queue == SLOW) last = i;
    for (int i = first; i <= last; i++) if (dispatches[i].queue == OTHER) other_count++;
    $display("%0s: largest quantum, %0d dispatches of queue %0d and %0d of queue %0d between its first and last",
             test_name, slow_count, SLOW, other_count, OTHER);
    require(other_count <= slow_count,
            $sformatf("queue %0d was passed over: %0d dispatches of queue %0d against its %0d",
                      SLOW, other_count, OTHER, slow_count));
  end
  void'(dispatch_shares(first, equal, pair, "largest quantum"));

  // c: back to the small quantum once the slow queue has been found empty
  progress("small quantum again");
  while (host.queues[SLOW].pending.size() > 0) serve_all();
  mark = dispatches.size();
  while (dispatch_count(OTHER, mark) < 3) serve_all();
  host.apb.write_ok(queue_register(SLOW, RSY_QR_QUANTUM), small_quantum);
  arrivals = desc_returns[SLOW].size();
  mark = dispatches.size();
  for (int j = 0; j < 3; j++) host.post(make_job(SLOW, slow_bins, QUIET), 0);
  host.ring(SLOW);
  while (dispatch_count(SLOW, mark) < 3 && dispatch_count(OTHER, mark) < 4 * VISITS) serve_all();
  check_slow_gaps(SLOW, OTHER, arrivals, mark, VISITS, "quantum 256 again");

  backlog_feeding = 0;
  serve_until_done();
  queue_closing();
  $display("FAIRNESS %0s %0.4f", build_name, worst);
endtask

// 26. unequal quanta whose round-robin cycle is not a whole number of windows
int unsigned completion_order[$];
int unsigned responses_seen[QUEUES];

always @(posedge clk) begin
  for (int q = 0; q < QUEUES; q++) begin
    if (in_reset) responses_seen[q] = u_hbm.completion_responses[q];
    else
      while (responses_seen[q] != u_hbm.completion_responses[q]) begin
        responses_seen[q]++;
        completion_order.push_back(q);
      end
  end
end

function automatic int unsigned common_divisor(int unsigned a, int unsigned b);
  while (b != 0) begin
    int unsigned rest = a % b;
    a = b;
    b = rest;
  end
  return a;
endfunction

task automatic test_fairness_window();
  localparam int unsigned SKIPPED = 32;
  int unsigned large_powers[8] = '{1024, 512, 512, 256, 256, 256, 128, 128};
  int unsigned large_ramp[8] = '{1024, 896, 768, 640, 512, 384, 256, 128};
  int unsigned small_powers[4] = '{1024, 512, 128, 128};
  int unsigned nbins = 1024;
  int unsigned quantum[QUEUES];
  int unsigned quantum_sum = 0;
  int unsigned divisor = nbins;
  int unsigned cycle_spectra;
  int unsigned measured;
  int unsigned posted[QUEUES];
  int unsigned worst_start = 0;
  int unsigned worst_queue = 0;
  real worst = 0.0;
  real worst_share = 0.0;
  string name;
  begin_queue_test(2000000);
  if (!$value$plusargs("FAIRNESS_QUANTA=%s", name)) name = "powers";
  foreach (quantum[q]) begin
    if (name == "powers") quantum[q] = (QUEUES == 8) ? large_powers[q%8] : small_powers[q%4];
    else if (name == "ramp" && QUEUES == 8) quantum[q] = large_ramp[q%8];
    else quantum[q] = 0;
  end
  if (quantum[0] == 0) begin
    fail($sformatf("%0s: no quanta '%0s' in the %0s build", test_name, name, build_name));
    return;
  end

  // one deficit round-robin cycle returns every deficit to its start, and the windows start
  // at every completion of one cycle
  foreach (quantum[q]) begin
    quantum_sum += quantum[q];
    divisor = common_divisor(divisor, quantum[q]);
  end
  cycle_spectra = quantum_sum / divisor;
  measured = SKIPPED + FAIRNESS_WINDOW + cycle_spectra - 1;
  $display("%0s: %0s, a round-robin cycle of %0d spectra, windows over completions %0d to %0d",
           test_name, name, cycle_spectra, SKIPPED, measured - 1);

  u_hbm.set_latency(50, 120);
  for (int q = 0; q < QUEUES; q++) begin
    host.setup_queue(q, 7, 4, quantum[q], 0);
    posted[q] = (measured * quantum[q] + quantum_sum - 1) / quantum_sum + 3;
    for (int j = 0; j < posted[q]; j++) host.post(make_job(q, nbins, QUIET), 0);
  end
  for (int q = 0; q < QUEUES; q++) host.ring(q);
  completion_order.delete();
  for (int q = 0; q < QUEUES; q++) host.enable(q);
  serve_until_done();
  queue_closing();

  // every queue still holds jobs after the last completion measured
  begin
    int unsigned done[QUEUES];
    foreach (done[q]) done[q] = 0;
    for (int i = 0; i < measured && i < completion_order.size(); i++) done[completion_order[i]]++;
    foreach (done[q])
      require(done[q] < posted[q], $sformatf("queue %0d ran out of jobs inside the windows", q));
  end
  require(completion_order.size() >= measured,
          $sformatf("%0d completions seen, the windows need %0d", completion_order.size(),
                    measured));

  for (int start = SKIPPED; start + FAIRNESS_WINDOW <= measured; start++) begin
    int unsigned count[QUEUES];
    foreach (count[q]) count[q] = 0;
    for (int i = start; i < start + FAIRNESS_WINDOW; i++) count[completion_order[i]]++;
    foreach (count[q]) begin
      real share = real'(count[q]) / real'(FAIRNESS_WINDOW);
      real target = real'(quantum[q]) / real'(quantum_sum);
      real deviation = share > target ? share - target : target - share;
      if (deviation > worst) begin
        worst = deviation;
        worst_share = share;
        worst_start = start;
        worst_queue = q;
      end
    end
  end
  $display("%0s: %0s, worst window starts at completion %0d, queue %0d share %0.4f, target %0.4f",
           test_name, name, worst_start, worst_queue, worst_share,
           real'(quantum[worst_queue]) / real'(quantum_sum));
  $display("FAIRNESS %0s %0s %0.4f", build_name, name, worst);
  if (worst > FAIRNESS_LIMIT)
    fail($sformatf("%0s %0s: a share is %0.4f from its target over a window of %0d completions, the limit is %0.2f",
                   test_name, name, worst, FAIRNESS_WINDOW, FAIRNESS_LIMIT));
endtask

// 27. a queue whose quantum is a quarter of its spectrum beside queues whose quanta cover theirs
task automatic test_wait_small_quantum();
  localparam int unsigned SLOW = 0;
  localparam int unsigned SLOW_JOBS = 8;
  int unsigned nbins = 1024;
  int unsigned quantum[QUEUES];
  int unsigned bound;
  int unsigned largest[QUEUES];
  int unsigned reached[QUEUES];
  int unsigned gaps = 0;
  int unsigned most = 0;
  int previous = -1;
  longint unsigned charged = 0;
  begin_queue_test(1500000);
  foreach (quantum[q]) quantum[q] = (q == SLOW) ? 256 : 1024;

  // visits needed to pay for one spectrum, each of which can dispatch every other queue once
  bound = (nbins + quantum[SLOW] - 1) / quantum[SLOW];

  u_hbm.set_latency(50, 120);
  for (int q = 0; q < QUEUES; q++) begin
    int unsigned jobs = (q == SLOW) ? SLOW_JOBS : SLOW_JOBS * bound + 4;
    host.setup_queue(q, 7, 4, quantum[q], 0);
    for (int j = 0; j < jobs; j++) host.post(make_job(q, nbins, QUIET), 0);
  end
  for (int q = 0; q < QUEUES; q++) host.ring(q);
  clear_monitors();
  for (int q = 0; q < QUEUES; q++) host.enable(q);
  serve_until_done();
  queue_closing();

  foreach (largest[q]) begin
    largest[q] = 0;
    reached[q] = 0;
  end
  foreach (dispatches[i]) begin
    if (dispatches[i].queue != SLOW) continue;
    if (previous >= 0) begin
      int unsigned others[QUEUES];
      foreach (others[q]) others[q] = 0;
      for (int j = previous + 1; j < i; j++) others[dispatches[j].queue]++;
      foreach (others[q]) begin
        if (others[q] > largest[q]) largest[q] = others[q];
        if (others[q] >= bound) reached[q]++;
      end
      gaps++;
    end
    previous = i;
  end
  foreach (host.completed[i]) charged += host.completed[i].completion[RSY_CW_CHARGE];
  require(charged == 0, $sformatf("jobs were charged %0d cycles, the bound assumes none", charged));
  require(gaps == SLOW_JOBS - 1, $sformatf("%0d gaps between dispatches of queue %0d, %0d expected",
                                           gaps, SLOW, SLOW_JOBS - 1));
  for (int q = 0; q < QUEUES; q++) begin
    if (q == SLOW) continue;
    $display("%0s: queue %0d dispatched at most %0d times between dispatches of queue %0d, %0d of %0d gaps at the bound of %0d",
             test_name, q, largest[q], SLOW, reached[q], gaps, bound);
    if (largest[q] > bound)
      fail($sformatf("%0s: queue %0d dispatched %0d times between dispatches of queue %0d, the bound is %0d",
                     test_name, q, largest[q], SLOW, bound));
    require(reached[q] > 0, $sformatf("queue %0d never reached the bound of %0d", q, bound));
    if (largest[q] > most) most = largest[q];
  end
  $display("WAIT %0s %0d, bound %0d", build_name, most, bound);
endtask

task automatic run_queue_test(string name, output bit found);
  found = 1;
  case (name)
    "fairness_weights": test_fairness_weights();
    "fairness_mixed": test_fairness_mixed();
    "ring_blocked_release": test_ring_blocked_release();
    "isolation": test_isolation();
    "isolation_sparse": test_isolation_sparse();
    "quota_last_item": test_quota_last_item();
    "quota_interval": test_quota_interval();
    "ring_full_own": test_ring_full_own();
    "abort_phases": test_abort_phases();
    "abort_resume": test_abort_resume();
    "read_error_cutoff": test_read_error_cutoff();
    "slverr_one_stream": test_slverr_one_stream();
    "desc_decerr": test_desc_decerr();
    "write_error": test_write_error();
    "completion_write_error": test_completion_write_error();
    "invalid_behind_long": test_invalid_behind_long();
    "ring_regs_busy": test_ring_regs_busy();
    "ring_move_after_drain": test_ring_move_after_drain();
    "quota_raised": test_quota_raised();
    "reset_all_queues": test_reset_all_queues();
    "header_map": test_header_map();
    "isolation_review": test_isolation_review();
    "abort_completion_outstanding": test_abort_completion_outstanding();
    "interval_rewrite": test_interval_rewrite();
    "deficit_saturation": test_deficit_saturation();
    "fairness_window": test_fairness_window();
    "wait_small_quantum": test_wait_small_quantum();
    default: begin
      run_corner_test(name, found);
      if (!found) run_abort_test(name, found);
    end
  endcase
endtask

`include "rsy_corner_tests.svh"
`include "rsy_abort_tests.svh"

// constrained-random multi-queue test, included in the body of rsy_tb after rsy_queue_tests.svh

// a ready queue can be passed over while its readiness reaches the visit pipeline, so the wait
// bound counts other dispatches only from this many cycles after readiness
localparam int unsigned RND_READY_SLACK = 16;
localparam int unsigned RND_STATUS_LIMIT = 300000;
localparam int unsigned RND_POLL = 16;

typedef struct {
  int unsigned queue;
  int unsigned epoch;
  bit read_error;
  bit desc_error;
  bit completion_error;
  bit dispatched;
  longint unsigned dispatch_cycle;
  int dispatch_index;
  longint unsigned abort_cycle;
  longint unsigned completion_aw;
  longint unsigned completion_b;
  bit settled;
  bit lost;
  bit discarded;
  bit cut;
  int unsigned records;
  int unsigned charge;
} rnd_info_t;

typedef struct {
  longint unsigned cycle;
  int unsigned queue;
  int unsigned slot;
  int unsigned nbins;
  int unsigned id;
  int unsigned epoch;
  longint unsigned cut;
  int unsigned hits;
} rnd_dispatch_t;

typedef struct {
  longint unsigned cycle;
  bit [31:0] value;
  int unsigned epoch;
} rnd_event_t;

typedef struct {
  longint unsigned address;
  bit completion;
} rnd_aw_t;

rsy_rand rnd;
bit rnd_active = 0;
longint unsigned rnd_aw_start;
bit rnd_aw_waiting = 0;
rnd_info_t rinfo[int unsigned];
rsy_job rjob[int unsigned];
int unsigned rnd_next_id = 1;
rnd_dispatch_t rdisp[$];
int rnd_occupant[2] = '{-1, -1};

// per queue
int unsigned rq_epoch[QUEUES];
longint unsigned rq_epoch_start[QUEUES][$];
int unsigned rq_quantum[QUEUES];
bit rq_interval_on[QUEUES];
bit rq_cand_errors[QUEUES];
int unsigned rq_budget[QUEUES];
int unsigned rq_posted[QUEUES];
longint unsigned rq_hold_until[QUEUES];
int unsigned rq_delay_max[QUEUES];
rnd_event_t rq_ctrl_log[QUEUES][$];
rnd_event_t rq_head_log[QUEUES][$];
longint unsigned rq_last_abort[QUEUES];
longint unsigned rq_desc_ok[QUEUES][$];
longint unsigned rq_desc_ar[QUEUES][$];
bit rq_desc_beat_error[QUEUES];
int unsigned rq_desc_outstanding[QUEUES];
longint unsigned rq_halt_cycle[QUEUES];
bit [5:4] rq_halt_kind[QUEUES];
rnd_aw_t rq_aw[QUEUES][$];
longint unsigned rq_completion_aw[QUEUES][$];
longint unsigned rq_completion_address[QUEUES][$];
longint unsigned rq_completion_b[QUEUES][$];
int unsigned rq_completion_b_error[QUEUES][$];
int unsigned rq_dispatch_count[QUEUES];
int unsigned rq_b_count[QUEUES];
longint unsigned rq_last_aw[QUEUES];
int unsigned rq_last_pointer[QUEUES];
longint unsigned rq_charged_from[QUEUES];
rnd_event_t rq_halt_log[QUEUES][$];
int unsigned rq_interval_quota[QUEUES];
bit rq_interval_unknown[QUEUES];
longint unsigned rnd_interval_written;
int unsigned rnd_interval;

// candidates of interval-quota queues as they left the peak units, and the filter's verdict on
// each candidate of a job, found from its records and drops
typedef enum byte {
  VERDICT_ACCEPTED,
  VERDICT_SPECTRUM,
  VERDICT_INTERVAL,
  VERDICT_NONE
} rnd_verdict_t;

typedef struct {
  longint unsigned cycle;
  int index;
} rnd_hit_t;

rnd_hit_t rnd_hits[$];
rnd_verdict_t rnd_verdicts[int unsigned][$];
int unsigned rq_quantum_log[QUEUES][$];
int unsigned rq_cand_size_log[QUEUES][$];

// totals the counters are compared with
longint unsigned rt_jobs[QUEUES];
longint unsigned rt_lost[QUEUES];
longint unsigned rt_records[QUEUES];
longint unsigned rt_drop_spectrum[QUEUES];
longint unsigned rt_drop_interval[QUEUES];
longint unsigned rt_drop_slack[QUEUES];
longint unsigned rt_bins[QUEUES];
longint unsigned rt_bins_slack[QUEUES];
int unsigned rt_read_errors[QUEUES];
int unsigned rt_read_error_slack[QUEUES];

// statistics
int unsigned rs_status[8];
int unsigned rs_events[string];
int unsigned rs_windows = 0;
int unsigned rs_skipped_windows = 0;
int unsigned rs_agents_done = 0;
bit rs_memory_stop = 0;

function automatic void rnd_count(string what);
  if (rs_events.exists(what)) rs_events[what]++;
  else rs_events[what] = 1;
endfunction

// monitors

always @(posedge clk) begin
  if (rnd_active && !in_reset) begin
    if (u_dut.sched_disp_valid === 1'b1) begin
      automatic rnd_dispatch_t entry;
      automatic int unsigned slot = u_dut.sched_disp_slot;
      automatic int unsigned queue = u_dut.sched_disp_queue;
      automatic bit [31:0] tag = u_dut.sched_slot_tag[slot*RSY_JTAG_W+:RSY_JTAG_W];
      entry.cycle = cycles;
      entry.queue = queue;
      entry.slot = slot;
      entry.nbins = u_dut.sched_slot_nbins[slot*RSY_NBINS_W+:RSY_NBINS_W];
      entry.id = tag;
      entry.epoch = rq_epoch[queue];
      entry.cut = 0;
      entry.hits = 0;
      if (rq_last_abort[queue] != 0 && cycles <= rq_last_abort[queue] + ABORT_REACH)
        entry.cut = rq_last_abort[queue];
      rnd_occupant[slot] = rdisp.size();
      if (!rinfo.exists(tag)) begin
        fail($sformatf("queue %0d dispatched tag 0x%08h, which was never posted", queue, tag));
      end else if (rinfo[tag].queue != queue || rinfo[tag].epoch != rq_epoch[queue]
                   || rinfo[tag].discarded) begin
        fail($sformatf("queue %0d dispatched tag 0x%08h of queue %0d ring %0d (discarded %0d)",
                       queue, tag, rinfo[tag].queue, rinfo[tag].epoch, rinfo[tag].discarded));
      end else if (rinfo[tag].dispatched) begin
        fail($sformatf("queue %0d dispatched tag 0x%08h twice", queue, tag));
      end else begin
        rinfo[tag].dispatched = 1;
        rinfo[tag].dispatch_cycle = cycles;
        rinfo[tag].dispatch_index = rdisp.size();
        if (rjob[tag].pointer != 16'(rq_last_pointer[queue] + 1))
          fail($sformatf("queue %0d dispatched descriptor %0d after %0d", queue,
                         rjob[tag].pointer, 16'(rq_last_pointer[queue])));
        rq_last_pointer[queue] = rjob[tag].pointer;
        if (entry.nbins != (rjob[tag].valid ? rjob[tag].nbins : 0))
          fail($sformatf("queue %0d tag 0x%08h dispatched with %0d bins, expected %0d", queue, tag,
                         entry.nbins, rjob[tag].valid ? rjob[tag].nbins : 0));
      end
      if (host.verbose > 0 && rinfo.exists(tag))
        $display("[%0d] queue %0d job %0d (tag %0d) at 0x%0h, %0d bins, read error %0d", cycles,
                 queue, rjob[tag].pointer, tag, rjob[tag].spectrum_address, rjob[tag].nbins,
                 rinfo[tag].read_error);
      rdisp.push_back(entry);
      rq_dispatch_count[queue]++;
    end

    for (int slot = 0; slot < 2; slot++) begin
      if (u_dut.rtn_fail_set[slot] === 1'b1 && host.verbose > 0)
        $display("[%0d] read error marked on slot %0d", cycles, slot);
      if (u_dut.rtn_fail_set[slot] === 1'b1 && rnd_occupant[slot] >= 0
          && rdisp[rnd_occupant[slot]].cut == 0)
        rdisp[rnd_occupant[slot]].cut = cycles;
    end

    if (u_dut.peak_valid[0] === 1'b1 && u_dut.peak_nodata[0] === 1'b0
        && rnd_occupant[u_dut.peak_slot[0]] >= 0) begin
      automatic int index = rnd_occupant[u_dut.peak_slot[0]];
      for (int level = 0; level < LEVELS; level++) begin
        if (u_dut.peak_hit[level] === 1'b1
            && (rdisp[index].cut == 0 || cycles <= rdisp[index].cut + CUT_REACH))
          rdisp[index].hits++;
        if (u_dut.peak_hit[level] === 1'b1 && rq_interval_on[rdisp[index].queue])
          rnd_hits.push_back('{cycles, index});
      end
    end

    // descriptor reads at the port
    if (axi_arvalid === 1'b1 && axi_arready === 1'b1 && axi_arid >= RSY_DESC_ID_BASE
        && axi_arid < RSY_DESC_ID_BASE + QUEUES) begin
      rq_desc_ar[axi_arid-RSY_DESC_ID_BASE].push_back(cycles);
      rq_desc_outstanding[axi_arid-RSY_DESC_ID_BASE]++;
    end
    if (axi_rvalid === 1'b1 && axi_rready === 1'b1 && axi_rid >= RSY_DESC_ID_BASE
        && axi_rid < RSY_DESC_ID_BASE + QUEUES) begin
      automatic int unsigned queue = axi_rid - RSY_DESC_ID_BASE;
      if (axi_rresp != RSY_RESP_OKAY) rq_desc_beat_error[queue] = 1;
      if (axi_rlast) begin
        // a read requested before the abort reached the scheduler is stale
        automatic longint unsigned requested =
            rq_desc_ar[queue].size() > 0 ? rq_desc_ar[queue].pop_front() : 0;
        automatic bit stale = rq_last_abort[queue] != 0
            && requested <= rq_last_abort[queue] + ABORT_REACH;
        rq_desc_outstanding[queue]--;
        if (host.verbose > 0)
          $display("[%0d] descriptor read of queue %0d returned, error %0d, stale %0d", cycles,
                   queue, rq_desc_beat_error[queue], stale);
        if (!stale && rq_desc_beat_error[queue]) begin
          if (rq_halt_cycle[queue] == 0) rq_halt_cycle[queue] = cycles;
          rq_halt_kind[queue] |= 2'b01;
          rq_halt_log[queue].push_back('{cycles, 0, rq_epoch[queue]});
        end else if (!stale) begin
          rq_desc_ok[queue].push_back(cycles);
        end
        rq_desc_beat_error[queue] = 0;
      end
    end

    // writes at the port, B in AW order per ID. A completion counts as issued when its AW is
    // first offered, because its record is fixed from then on.
    if (axi_awvalid === 1'b1 && !rnd_aw_waiting) rnd_aw_start = cycles;
    rnd_aw_waiting = axi_awvalid === 1'b1 && axi_awready !== 1'b1;
    if (axi_awvalid === 1'b1 && axi_awready === 1'b1 && axi_awid < QUEUES) begin
      automatic rnd_aw_t aw;
      aw.address = axi_awaddr;
      aw.completion = in_desc_ring(axi_awid, axi_awaddr);
      rq_aw[axi_awid].push_back(aw);
      rq_last_aw[axi_awid] = cycles;
      if (aw.completion) begin
        rq_completion_aw[axi_awid].push_back(rnd_aw_start);
        rq_completion_address[axi_awid].push_back(axi_awaddr);
      end
    end
    if (axi_bvalid === 1'b1 && axi_bready === 1'b1 && axi_bid < QUEUES) begin
      if (rq_aw[axi_bid].size() == 0) begin
        fail($sformatf("B for AWID %0d with no write outstanding", axi_bid));
      end else begin
        automatic rnd_aw_t aw = rq_aw[axi_bid].pop_front();
        if (aw.completion) begin
          rq_completion_b[axi_bid].push_back(cycles);
          rq_completion_b_error[axi_bid].push_back(axi_bresp != RSY_RESP_OKAY);
          rq_b_count[axi_bid]++;
          if (axi_bresp != RSY_RESP_OKAY) begin
            if (rq_halt_cycle[axi_bid] == 0) rq_halt_cycle[axi_bid] = cycles;
            rq_halt_kind[axi_bid] |= 2'b10;
            rq_halt_log[axi_bid].push_back('{cycles, 0, rq_epoch[axi_bid]});
          end
        end
      end
    end
  end
end

// the shortest time between the charges of two jobs of one slot, and how often two came
// within 64 cycles while the visits ran
longint unsigned rnd_slot_charge[2];
longint unsigned rnd_charge_gap = 0;
bit rnd_visits_ran[2];

always @(posedge clk) begin
  if (!rnd_active || in_reset) begin
    rnd_slot_charge = '{0, 0};
    rnd_visits_ran = '{0, 0};
  end else begin
    for (int slot = 0; slot < 2; slot++)
      if (u_dut.u_sched.u_drr.visit_open === 1'b1) rnd_visits_ran[slot] = 1;
    if (u_dut.lkp_charge_valid === 1'b1) begin
      automatic int unsigned slot = u_dut.lkp_charge_slot;
      if (rnd_slot_charge[slot] != 0) begin
        automatic longint unsigned gap = cycles - rnd_slot_charge[slot];
        if (rnd_charge_gap == 0 || gap < rnd_charge_gap) rnd_charge_gap = gap;
        if (gap < 64 && rnd_visits_ran[slot]) rnd_count("two charges of one slot within 64 cycles");
      end
      rnd_slot_charge[slot] = cycles;
      rnd_visits_ran[slot] = 0;
    end
  end
end

// stimulus

function automatic int unsigned rnd_beats();
  int unsigned pick = rnd.range(0, 99);
  int unsigned unit = RSY_BEAT_BINS == 32 ? 1 : 2;
  if (pick < 35) return unit * rnd.range(1, 8);
  if (pick < 75) return unit * rnd.range(9, 64);
  if (pick < 95) return unit * rnd.range(65, 192);
  return unit * rnd.range(256, 768);
endfunction

function automatic void rnd_thresholds(ref int unsigned thresh[]);
  int unsigned style = rnd.range(0, 9);
  thresh = new[LEVELS];
  for (int level = 1; level <= LEVELS; level++) begin
    int unsigned n = 1 << level;
    int unsigned pick = rnd.range(0, 99);
    if (style == 0) pick = 0;
    if (pick < 8) thresh[level-1] = 0;
    else if (pick < 18) thresh[level-1] = 24'hffffff;
    else if (pick < 26) thresh[level-1] = (1 << RSY_SUM_W) - 1;
    else if (pick < 36) thresh[level-1] = rnd.range(0, 400 * n);
    else thresh[level-1] = 256 * n + rnd.range(0, 80) * 256 * isqrt(n * 100) / 100;
  end
endfunction

function automatic rsy_spectrum rnd_spectrum(int unsigned nbins, bit fresh);
  longint unsigned key = (longint'(nbins) << 4) | rnd.range(0, 2);
  int unsigned power[];
  if (!fresh && spectrum_cache.exists(key)) return spectrum_cache[key];
  case (rnd.range(0, 5))
    0: begin
      noisy_pulsar(nbins, power);
      clamp_low(power, 1);
    end
    1: gen.ramp(nbins, power, rnd.range(0, 3000), rnd.range(0, 65000 / nbins + 1));
    2: begin
      power = new[nbins];
      foreach (power[i]) power[i] = rnd.range(0, 65535);
    end
    default: noisy_pulsar(nbins, power);
  endcase
  if (fresh) return host.new_spectrum(power);
  spectrum_cache[key] = host.new_spectrum(power);
  return spectrum_cache[key];
endfunction

// a job of the queue's current ring, with its side conditions drawn, or a valid job of the
// given number of beats
function automatic rsy_job rnd_make_job(int unsigned queue, int unsigned beats = 0);
  rsy_queue_state state = host.queues[queue];
  int unsigned nbins = (beats != 0 ? beats : rnd_beats()) * BINS_PER_BEAT;
  int unsigned thresh[];
  int unsigned pick = beats != 0 ? 50 : rnd.range(0, 99);
  bit read_error = pick >= 94;
  rsy_spectrum spectrum = rnd_spectrum(nbins, read_error);
  rsy_job job;
  rnd_info_t info;
  rnd_thresholds(thresh);
  if (read_error && host.verbose > 0)
    $display("[%0d] queue %0d job tag %0d reads an error beat", cycles, queue, rnd_next_id);
  job = host.new_job(queue, spectrum, rnd.range(1, 8), thresh);
  job.tag = rnd_next_id++;
  info = '{default: 0};
  info.queue = queue;
  info.epoch = rq_epoch[queue];
  info.dispatch_index = -1;

  // invalid descriptors
  if (pick < 7) begin
    case (rnd.range(0, 4))
      0: job.spectrum_address += 64 * rnd.range(1, 3);
      1: job.nbins -= BINS_PER_BEAT / 2;
      2: job.nbins = 0;
      3: job.nbins = (1 << RSY_BIN_W) + BINS_PER_BEAT;
      default: job.window = rnd.percent(50) ? 0 : rnd.range(9, 15);
    endcase
  end else if (read_error) begin
    longint unsigned address = job.spectrum_address + 2 * rnd.range(0, nbins - 1);
    address -= address % BEAT_BYTES;
    host.memory.add_read_error(address, BEAT_BYTES,
                               rnd.percent(50) ? RSY_RESP_SLVERR : RSY_RESP_DECERR);
    info.read_error = 1;
  end
  rinfo[job.tag] = info;
  rjob[job.tag] = job;
  return job;
endfunction

task automatic rnd_write_ctrl(int unsigned queue, bit [31:0] value);
  rnd_event_t entry;
  host.apb.write_ok(queue_register(queue, RSY_QR_CTRL), value);
  entry.cycle = cycles;
  entry.value = value;
  entry.epoch = rq_epoch[queue];
  rq_ctrl_log[queue].push_back(entry);
  if (value[2]) rq_last_abort[queue] = cycles;
endtask

task automatic rnd_write_head(int unsigned queue);
  rnd_event_t entry;
  release_ring(queue);
  entry.cycle = cycles;
  entry.value = host.queues[queue].cand_head;
  entry.epoch = rq_epoch[queue];
  rq_head_log[queue].push_back(entry);
endtask

// new rings, quota and quantum, only while the queue is idle
task automatic rnd_setup_rings(int unsigned queue);
  int unsigned desc_size = rnd.range(2, 6);
  int unsigned cand_size = rnd.range(6, 14);
  int unsigned quota;
  int unsigned pick = rnd.range(0, 99);
  if (pick < 8) quota = 0;
  else if (pick < 35) quota = rnd.range(1, 48);
  else if (pick < 85) quota = rnd.range(49, (1 << cand_size) / 2);
  else if (pick < 93) quota = 1 << cand_size;
  else quota = (1 << cand_size) + rnd.range(1, 100);
  if (rnd.percent(60)) rq_quantum[queue] = rnd.range(64, 2048);
  else rq_quantum[queue] = rnd.range(8192, 40000);
  host.setup_queue(queue, desc_size, cand_size, rq_quantum[queue], quota);
  rq_epoch[queue]++;
  rq_epoch_start[queue].push_back(cycles);
  rq_quantum_log[queue].push_back(rq_quantum[queue]);
  rq_cand_size_log[queue].push_back(cand_size);
  rq_last_pointer[queue] = 16'hffff;
  rq_halt_cycle[queue] = 0;
  rq_halt_kind[queue] = 0;
  rq_completion_aw[queue].delete();
  rq_completion_address[queue].delete();
  rq_completion_b[queue].delete();
  rq_completion_b_error[queue].delete();
  rq_dispatch_count[queue] = 0;
  rq_b_count[queue] = 0;
  rq_cand_errors[queue] = 0;
  // one beat of the candidate ring answers an error, on queues whose records are identified
  // by position
  if (!rq_interval_on[queue] && rnd.percent(25)) begin
    longint unsigned bytes = RSY_REC_BYTES * (64'd1 << (cand_size < 8 ? cand_size : 8));
    longint unsigned offset = BEAT_BYTES * rnd.range(0, bytes / BEAT_BYTES - 1);
    host.memory.add_write_error(host.queues[queue].cand_base + offset, BEAT_BYTES,
                                rnd.percent(50) ? RSY_RESP_SLVERR : RSY_RESP_DECERR);
    rq_cand_errors[queue] = 1;
  end
  begin
    rnd_event_t entry;
    entry.cycle = cycles;
    entry.value = 0;
    entry.epoch = rq_epoch[queue];
    rq_head_log[queue].push_back(entry);
  end
endtask

function automatic void rnd_drop_ranges(ref error_range_t ranges[$], input longint unsigned base,
                                        longint unsigned bytes);
  for (int i = ranges.size() - 1; i >= 0; i--)
    if (ranges[i].base >= base && ranges[i].base < base + bytes) ranges.delete(i);
endfunction

// posts a few descriptors if the ring has room
task automatic rnd_post(int unsigned queue);
  rsy_queue_state state = host.queues[queue];
  int unsigned count = rnd.range(1, 4);
  int unsigned room;
  repeat (count) begin
    rsy_job job;
    longint unsigned slot;
    room = (1 << state.desc_size_log2) - 16'(state.desc_tail - state.desc_head);
    if (room == 0 || rq_posted[queue] >= rq_budget[queue]) break;
    job = rnd_make_job(queue);
    slot = state.desc_base + RSY_DESC_BYTES * (state.desc_tail % (1 << state.desc_size_log2));
    if (rnd.percent(1)) begin
      host.memory.add_read_error(slot, RSY_DESC_BYTES,
                                 rnd.percent(50) ? RSY_RESP_SLVERR : RSY_RESP_DECERR);
      rinfo[job.tag].desc_error = 1;
    end else if (rnd.percent(1)) begin
      host.memory.add_write_error(slot, RSY_DESC_BYTES,
                                  rnd.percent(50) ? RSY_RESP_SLVERR : RSY_RESP_DECERR);
      rinfo[job.tag].completion_error = 1;
    end
    host.post(job, 0);
    rq_posted[queue]++;
    if (rnd.percent(70)) host.ring(queue);
  end
  if (rnd.percent(80)) host.ring(queue);
endtask

// record classification

function automatic bit rnd_in_error_beat(longint unsigned address);
  longint unsigned beat = address - address % BEAT_BYTES;
  return host.memory.error_resp(host.memory.write_errors, beat, BEAT_BYTES) != RSY_RESP_OKAY;
endfunction

function automatic longint unsigned rnd_record_address(int unsigned queue, bit [31:0] index);
  rsy_queue_state state = host.queues[queue];
  return state.cand_base + RSY_REC_BYTES * (index & ((64'd1 << state.cand_size_log2) - 1));
endfunction

// Checks the records a job wrote and the drops it reports against the filter's rule order.
// Records must be the model's candidates in order. Before the last written record every
// candidate is accounted for exactly, and a job that was cut may have passed up to `reach`
// candidates through the filter. A lost completion reports no drops, so they are not compared.
function automatic void rnd_check_records(rsy_job job, string what, int unsigned records,
                                          int unsigned drop_spectrum, int unsigned drop_interval,
                                          bit cut, int unsigned reach, bit compare_drops,
                                          output bit wrote_error_beat);
  rsy_queue_state state = host.queues[job.queue];
  int unsigned matched[$];
  int next = 0;
  int unsigned accepted = 0;
  int unsigned spectrum_drops = 0;
  int unsigned interval_drops = 0;
  int unsigned tail;
  int unsigned m = 0;
  bit interval = rq_interval_on[job.queue];
  wrote_error_beat = 0;

  for (int unsigned r = 0; r < records; r++) begin
    longint unsigned address = rnd_record_address(job.queue, state.cand_tail + r);
    int unsigned seen[4];
    int found = -1;
    for (int w = 0; w < 4; w++) seen[w] = host.memory.read32(address + 4 * w);
    if (rnd_in_error_beat(address)) begin
      wrote_error_beat = 1;
      found = next;
    end else begin
      for (int c = next; c < job.candidates.size() && found < 0; c++) begin
        if (job.candidates[c].bin == (seen[0] & 32'h7fffff)
            && job.candidates[c].level == ((seen[3] >> 8) & 7)) begin
          int unsigned expected[4];
          host.model.record_words(job.queue, job.beam, job.dm, job.candidates[c], expected);
          found = c;
          for (int w = 0; w < 4; w++)
            if (seen[w] != expected[w])
              fail($sformatf("%0s record %0d (bin %0d level %0d) word %0d is 0x%08h, not 0x%08h",
                             what, r, job.candidates[c].bin, job.candidates[c].level, w, seen[w],
                             expected[w]));
        end
      end
    end
    if (found < 0 || found >= job.candidates.size()) begin
      fail($sformatf("%0s record %0d (0x%08h 0x%08h 0x%08h 0x%08h) is not a later candidate of the model",
                     what, r, seen[0], seen[1], seen[2], seen[3]));
      break;
    end
    matched.push_back(found);
    next = found + 1;
    host.memory.fill(address, RSY_REC_BYTES, POISON);
    host.records_checked++;
  end
  if (matched.size() != records) return;

  // every candidate up to the last record passed the filter
  rnd_verdicts[job.tag] = {};
  for (int c = 0; c < next; c++) begin
    if (m < matched.size() && matched[m] == c) begin
      if (accepted >= job.quota)
        fail($sformatf("%0s candidate %0d accepted past the quota of %0d", what, c, job.quota));
      accepted++;
      m++;
      rnd_verdicts[job.tag].push_back(VERDICT_ACCEPTED);
    end else if (accepted >= job.quota) begin
      spectrum_drops++;
      rnd_verdicts[job.tag].push_back(VERDICT_SPECTRUM);
    end else begin
      interval_drops++;
      rnd_verdicts[job.tag].push_back(VERDICT_INTERVAL);
    end
  end
  if (interval_drops > 0 && !interval)
    fail($sformatf("%0s: %0d candidates left out before its last record with no interval quota",
                   what, interval_drops));

  // candidates after the last record are all drops of one kind
  tail = job.candidates.size() - next;
  if (!cut) begin
    if (accepted >= job.quota) spectrum_drops += tail;
    else interval_drops += tail;
    repeat (tail)
      rnd_verdicts[job.tag].push_back(accepted >= job.quota ? VERDICT_SPECTRUM : VERDICT_INTERVAL);
    if (!interval && accepted < job.quota && tail > 0)
      fail($sformatf("%0s: %0d records, the model gives %0d", what, records,
                     records + tail));
    if (compare_drops && (drop_spectrum != spectrum_drops || drop_interval != interval_drops))
      fail($sformatf("%0s: drops %0d per spectrum and %0d per interval, the records imply %0d and %0d",
                     what, drop_spectrum, drop_interval, spectrum_drops, interval_drops));
  end else begin
    int unsigned limit = reach > next ? reach - next : 0;
    if (records > reach)
      fail($sformatf("%0s: %0d records, but only %0d candidates left the peak units before the cut",
                     what, records, reach));
    if (limit > tail) limit = tail;
    if (!compare_drops && interval) rq_interval_unknown[job.queue] = 1;
    if (compare_drops) begin
      int unsigned passed = accepted >= job.quota ? drop_spectrum - spectrum_drops
                                                  : drop_interval - interval_drops;
      for (int unsigned c = 0; c < tail; c++)
        rnd_verdicts[job.tag].push_back(c >= passed ? VERDICT_NONE
                                        : accepted >= job.quota ? VERDICT_SPECTRUM
                                        : VERDICT_INTERVAL);
      if (accepted >= job.quota) begin
        if (drop_interval != interval_drops || drop_spectrum < spectrum_drops
            || drop_spectrum > spectrum_drops + limit)
          fail($sformatf("%0s: drops %0d per spectrum and %0d per interval after a cut, allowed %0d to %0d and %0d",
                         what, drop_spectrum, drop_interval, spectrum_drops,
                         spectrum_drops + limit, interval_drops));
      end else begin
        if (!interval) limit = 0;
        if (drop_spectrum != spectrum_drops || drop_interval < interval_drops
            || drop_interval > interval_drops + limit)
          fail($sformatf("%0s: drops %0d per spectrum and %0d per interval after a cut, allowed %0d and %0d to %0d",
                         what, drop_spectrum, drop_interval, spectrum_drops, interval_drops,
                         interval_drops + limit));
      end
    end
  end
endfunction

// a job's record range touches a beat of the ring that answers an error
function automatic bit rnd_range_has_error(int unsigned queue, bit [31:0] first, int unsigned records);
  for (int unsigned r = 0; r < records; r++)
    if (rnd_in_error_beat(rnd_record_address(queue, first + r))) return 1;
  return 0;
endfunction

// settles one completion in ring order
function automatic void rnd_settle(rsy_job job, longint unsigned slot, bit lost,
                                   int unsigned lost_records);
  rsy_queue_state state = host.queues[job.queue];
  rnd_info_t info = rinfo[job.tag];
  string what = $sformatf("queue %0d job %0d (tag %0d)", job.queue, job.pointer, job.tag);
  int unsigned words[16];
  int unsigned status;
  bit [7:0] allowed;
  bit aborted;
  bit full_abort_ok;
  bit read_cut;
  bit cut;
  int unsigned reach = '1;
  int unsigned records;
  int unsigned issued;
  bit wrote_error_beat;
  bit error_expected;
  longint unsigned aw_cycle = 0;
  longint unsigned b_cycle = 0;
  bit b_error = 0;

  if (!info.dispatched) fail($sformatf("%0s completed without a dispatch", what));
  if (rq_completion_aw[job.queue].size() == 0 || rq_completion_b[job.queue].size() == 0) begin
    fail($sformatf("%0s completed with no completion write seen", what));
  end else begin
    aw_cycle = rq_completion_aw[job.queue].pop_front();
    if (rq_completion_address[job.queue].pop_front() != slot)
      fail($sformatf("%0s: completion written out of ring order", what));
    b_cycle = rq_completion_b[job.queue].pop_front();
    b_error = rq_completion_b_error[job.queue].pop_front();
  end
  if (b_error != info.completion_error)
    fail($sformatf("%0s: completion write response error %0d, expected %0d", what, b_error,
                   info.completion_error));
  info.completion_aw = aw_cycle;
  info.completion_b = b_cycle;

  aborted = info.abort_cycle != 0;
  full_abort_ok = aborted && aw_cycle <= info.abort_cycle + ABORT_REACH;
  if (info.dispatch_index >= 0) begin
    rnd_dispatch_t entry = rdisp[info.dispatch_index];
    read_cut = info.read_error && entry.cut != 0 && (!aborted || entry.cut < info.abort_cycle);
    if (entry.cut != 0) reach = entry.hits;
  end else begin
    read_cut = 0;
  end

  if (lost) begin
    foreach (words[i]) words[i] = 0;
  end else begin
    foreach (words[i]) words[i] = host.memory.read32(slot + 4 * i);
  end
  job.completion = words;
  status = lost ? 7 : words[RSY_CW_STATUS] & 7;

  // allowed status, by the specification's order INVALID, ABORTED, READ_ERROR, WRITE_ERROR
  if (!job.valid) allowed = 1 << RSY_ST_INVALID;
  else if (aborted && !full_abort_ok) allowed = 1 << RSY_ST_ABORTED;
  else if (info.read_error) allowed = 1 << RSY_ST_READ_ERROR;
  else allowed = (1 << RSY_ST_OK) | (1 << RSY_ST_WRITE_ERROR);
  if (full_abort_ok && job.valid) allowed |= 1 << RSY_ST_ABORTED;
  // a job aborted before its error beat was read ends without the error
  if (info.read_error && aborted) allowed |= 1 << RSY_ST_ABORTED;

  if (!lost) begin
    if (!allowed[status])
      fail($sformatf("%0s ended with status %0d, allowed mask 0x%0h", what, status, allowed));
    if (words[RSY_CW_STATUS] >> 3 != 32'h1000_0000)
      fail($sformatf("%0s: completion word 0 is 0x%08h", what, words[RSY_CW_STATUS]));
    if (words[RSY_CW_TAG] != job.tag)
      fail($sformatf("%0s: completion tag 0x%08h", what, words[RSY_CW_TAG]));
    if (words[RSY_CW_FIRST] != state.cand_tail)
      fail($sformatf("%0s: first record %0d, expected %0d", what, words[RSY_CW_FIRST],
                     state.cand_tail));
    for (int i = 8; i < 16; i++)
      if (words[i] != 0) fail($sformatf("%0s: completion word %0d is 0x%08h", what, i, words[i]));
    if (words[RSY_CW_CHARGE] > aw_cycle - info.dispatch_cycle)
      fail($sformatf("%0s: %0d cycles charged in %0d cycles from dispatch to completion", what,
                     words[RSY_CW_CHARGE], aw_cycle - info.dispatch_cycle));
    host.check_charge(job, status, words[RSY_CW_CHARGE]);
  end else begin
    // the slot still holds the descriptor
    int unsigned descriptor[16];
    host.issue_stalls.delete({32'(job.queue), 32'(job.tag)});
    host.model.descriptor_words(job.spectrum_address, job.nbins, job.window, job.beam, job.dm,
                                job.tag, job.thresh, descriptor);
    for (int i = 0; i < 16; i++)
      if (host.memory.read32(slot + 4 * i) != descriptor[i])
        fail($sformatf("%0s: slot word %0d is 0x%08h after a failed completion write", what, i,
                       host.memory.read32(slot + 4 * i)));
  end

  // records and drops
  cut = read_cut || (aborted && !full_abort_ok);
  if (lost) cut = cut || info.read_error;
  else if (status == RSY_ST_READ_ERROR) cut = 1;
  if (!lost && status == RSY_ST_READ_ERROR
      && (info.dispatch_index < 0 || rdisp[info.dispatch_index].cut == 0))
    fail($sformatf("%0s: READ_ERROR with no error beat marked on its slot", what));
  records = lost ? lost_records : words[RSY_CW_RECORDS];
  issued = words[RSY_CW_BINS];
  if (!job.valid) begin
    if (!lost && (records != 0 || words[RSY_CW_DROP_SPECTRUM] != 0
                  || words[RSY_CW_DROP_INTERVAL] != 0 || issued != 0 || words[RSY_CW_CHARGE] != 0))
      fail($sformatf("%0s: invalid job reports %0d records, %0d and %0d drops, %0d bins, charge %0d",
                     what, records, words[4], words[5], issued, words[7]));
    if (lost && records != 0) fail($sformatf("%0s: invalid job wrote %0d records", what, records));
  end else begin
    rnd_check_records(job, what, records, words[RSY_CW_DROP_SPECTRUM],
                      words[RSY_CW_DROP_INTERVAL], cut, reach, !lost, wrote_error_beat);
    if (!lost && !cut && issued != job.nbins)
      fail($sformatf("%0s: %0d bins issued, expected %0d", what, issued, job.nbins));
    if (!lost && cut && issued > job.nbins)
      fail($sformatf("%0s: %0d bins issued of %0d", what, issued, job.nbins));
    error_expected = rnd_range_has_error(job.queue, state.cand_tail, records);
    if (!lost && (status == RSY_ST_OK || status == RSY_ST_WRITE_ERROR)
        && error_expected != (status == RSY_ST_WRITE_ERROR))
      fail($sformatf("%0s: status %0d, its records %0s a beat that answers an error", what, status,
                     error_expected ? "touch" : "do not touch"));
  end

  // totals
  rs_status[status]++;
  state.cand_tail += records;
  state.records += records;
  rt_records[job.queue] += records;
  if (lost) begin
    rt_lost[job.queue]++;
    rt_drop_slack[job.queue] += job.candidates.size();
    rt_bins_slack[job.queue] += job.valid ? job.nbins : 0;
    if (info.read_error) rt_read_error_slack[job.queue]++;
  end else begin
    rt_jobs[job.queue]++;
    rt_drop_spectrum[job.queue] += words[RSY_CW_DROP_SPECTRUM];
    rt_drop_interval[job.queue] += words[RSY_CW_DROP_INTERVAL];
    rt_bins[job.queue] += issued;
    if (status == RSY_ST_READ_ERROR) rt_read_errors[job.queue]++;
    else if (info.read_error && status == RSY_ST_ABORTED) rt_read_error_slack[job.queue]++;
  end
  info.settled = 1;
  info.lost = lost;
  info.cut = cut;
  info.records = records;
  info.charge = lost ? '1 : words[RSY_CW_CHARGE];
  if (info.charge != 0 && (rq_charged_from[job.queue] == 0
                           || info.dispatch_cycle < rq_charged_from[job.queue]))
    rq_charged_from[job.queue] = info.dispatch_cycle;
  rinfo[job.tag] = info;
  job.status = status;
  job.done = 1;
  host.jobs_checked++;
  if (cut || lost) cut_jobs.push_back(job);
endfunction

// reads DESC_HEAD and settles what it passed. A job whose completion write fails is left for
// the recovery, which knows its record count.
task automatic rnd_serve(int unsigned queue, bit recovering = 0);
  rsy_queue_state state = host.queues[queue];
  bit [31:0] head;
  bit [31:0] irq_status;
  bit [31:0] tail_register;
  int unsigned advanced;
  int unsigned settled = 0;
  host.apb.read_ok(queue_register(queue, RSY_QR_IRQ_STATUS), irq_status);
  if (irq_status[RSY_QI_ERROR] && rq_halt_cycle[queue] == 0)
    fail($sformatf("queue %0d: ERROR interrupt with no error response seen", queue));
  if (irq_status != 0) host.apb.write_ok(queue_register(queue, RSY_QR_IRQ_STATUS), irq_status);
  host.apb.read_ok(queue_register(queue, RSY_QR_DESC_HEAD), head);
  if (recovering) host.apb.read_ok(queue_register(queue, RSY_QR_CAND_TAIL), tail_register);
  advanced = 16'(head[15:0] - state.desc_head);
  if (advanced > state.pending.size()) begin
    fail($sformatf("queue %0d: DESC_HEAD moved from %0d to %0d with %0d jobs posted", queue,
                   state.desc_head, head[15:0], state.pending.size()));
    advanced = state.pending.size();
  end
  for (int i = 0; i < advanced; i++) begin
    rsy_job job = state.pending[0];
    longint unsigned slot = state.desc_base
        + RSY_DESC_BYTES * (state.desc_head % (1 << state.desc_size_log2));
    bit lost = rinfo[job.tag].completion_error;
    int unsigned lost_records = 0;
    if (lost && !recovering) break;
    if (lost) begin
      // the next completion's first record, or CAND_TAIL, gives the lost job's records
      if (i + 1 < advanced) begin
        longint unsigned next_slot = state.desc_base
            + RSY_DESC_BYTES * (16'(state.desc_head + 1) % (1 << state.desc_size_log2));
        lost_records = host.memory.read32(next_slot + 4 * RSY_CW_FIRST) - state.cand_tail;
      end else begin
        lost_records = tail_register - state.cand_tail;
      end
    end
    void'(state.pending.pop_front());
    rnd_settle(job, slot, lost, lost_records);
    host.memory.fill_lines(slot, RSY_DESC_BYTES, POISON);
    host.completed.push_back(job);
    state.desc_head++;
    settled++;
  end
  if (recovering && tail_register != state.cand_tail)
    fail($sformatf("queue %0d: CAND_TAIL %0d with the queue idle, the completions give %0d", queue,
                   tail_register, state.cand_tail));
  if (state.cand_head != state.cand_tail && cycles >= rq_hold_until[queue]) rnd_write_head(queue);
endtask

// polls QSTATUS until a bit has the value, serving the queue meanwhile
task automatic rnd_wait_status(int unsigned queue, int unsigned bit_index, string what,
                               output longint unsigned when, input bit value = 1);
  bit [31:0] status;
  longint unsigned start = cycles;
  forever begin
    read_status(queue, status);
    if (status[bit_index] == value) break;
    if (cycles - start > RND_STATUS_LIMIT) begin
      fail($sformatf("queue %0d: QSTATUS 0x%0h, %0s not reached after %0d cycles", queue, status,
                     what, RND_STATUS_LIMIT));
      break;
    end
    host.idle(RND_POLL);
  end
  when = cycles;
endtask

// marks the jobs in a slot at an abort, and those dispatched while it reached the scheduler
function automatic void rnd_mark_aborted(int unsigned queue, longint unsigned abort_cycle);
  rsy_queue_state state = host.queues[queue];
  for (int i = 0; i < state.pending.size(); i++) begin
    rsy_job job = state.pending[i];
    bit in_slot;
    if (!rinfo[job.tag].dispatched || rinfo[job.tag].abort_cycle != 0) continue;
    if (rinfo[job.tag].dispatch_cycle > abort_cycle + ABORT_REACH) continue;
    in_slot = i >= rq_completion_b[queue].size() || rq_completion_b[queue][i] > abort_cycle;
    if (in_slot) rinfo[job.tag].abort_cycle = abort_cycle;
  end
endfunction

// no job of the queue in a slot and nothing written since the status was seen
function automatic void rnd_check_quiet(int unsigned queue, string what);
  if (rq_b_count[queue] != rq_dispatch_count[queue])
    fail($sformatf("queue %0d: %0s with %0d jobs dispatched and %0d completed", queue, what,
                   rq_dispatch_count[queue], rq_b_count[queue]));
endfunction

task automatic rnd_abort(int unsigned queue);
  longint unsigned abort_cycle;
  longint unsigned done_cycle;
  rnd_count("abort");
  rnd_write_ctrl(queue, 32'h4);
  progress($sformatf("queue %0d aborted", queue));
  abort_cycle = cycles;
  if (rq_aw[queue].size() > 0) rnd_count("abort with writes outstanding");
  for (int slot = 0; slot < 2; slot++)
    if (rnd_occupant[slot] >= 0 && rdisp[rnd_occupant[slot]].queue == queue
        && rinfo.exists(rdisp[rnd_occupant[slot]].id)
        && reads_outstanding(rjob[rdisp[rnd_occupant[slot]].id].spectrum_address,
                             2 * rjob[rdisp[rnd_occupant[slot]].id].nbins))
      rnd_count("abort with spectrum bursts outstanding");
  for (int slot = 0; slot < 2; slot++)
    if (rnd_occupant[slot] >= 0 && rdisp[rnd_occupant[slot]].queue == queue
        && rdisp[rnd_occupant[slot]].cut == 0)
      rdisp[rnd_occupant[slot]].cut = abort_cycle;
  rnd_wait_status(queue, RSY_QS_ABORT_DONE, "ABORT_DONE", done_cycle);
  rnd_mark_aborted(queue, abort_cycle);
  rnd_check_quiet(queue, "ABORT_DONE");
  if (rq_desc_outstanding[queue] != 0)
    fail($sformatf("queue %0d: ABORT_DONE with a descriptor read outstanding", queue));
  host.idle(rnd.range(1, 2000));
  rnd_serve(queue);
  if (rq_last_aw[queue] > done_cycle)
    fail($sformatf("queue %0d wrote at cycle %0d, after ABORT_DONE at %0d", queue,
                   rq_last_aw[queue], done_cycle));
  rnd_write_ctrl(queue, 32'h1);
endtask

// A zero-bin job and two short ones, then an abort as soon as the last is dispatched, so that
// jobs of one slot end close together while the visits of other queues run
task automatic rnd_turnover(int unsigned queue);
  rsy_queue_state state = host.queues[queue];
  int unsigned target = rq_dispatch_count[queue];
  longint unsigned limit = cycles + 50000;
  longint unsigned served = cycles;
  rnd_count("quick turnover");
  for (int j = 0; j < 3; j++) begin
    rsy_job job;
    if (16'(state.desc_tail - state.desc_head) >= (1 << state.desc_size_log2)
        || rq_posted[queue] >= rq_budget[queue])
      break;
    job = rnd_make_job(queue, j == 0 ? 1 : rnd.range(1, 2));
    if (j == 0) job.nbins = 0;
    host.post(job, 0);
    rq_posted[queue]++;
    target++;
  end
  host.ring(queue);
  while (rq_dispatch_count[queue] < target && cycles < limit && rq_halt_cycle[queue] == 0) begin
    @(posedge clk);
    if (cycles > served + 2000) begin
      rnd_serve(queue);
      served = cycles;
    end
  end
  if (rq_dispatch_count[queue] < target) return;
  rnd_count("quick turnover aborted at its last dispatch");
  rnd_abort(queue);
endtask

task automatic rnd_drain(int unsigned queue);
  longint unsigned drained;
  rnd_count("drain");
  rnd_write_ctrl(queue, 32'h3);
  rnd_wait_status(queue, RSY_QS_DRAINED, "DRAINED", drained);
  rnd_check_quiet(queue, "DRAINED");
  host.idle(rnd.range(1, 3000));
  rnd_serve(queue);
  if (rq_last_aw[queue] > drained)
    fail($sformatf("queue %0d wrote at cycle %0d, after DRAINED at %0d", queue, rq_last_aw[queue],
                   drained));
  rnd_write_ctrl(queue, 32'h1);
endtask

task automatic rnd_pause(int unsigned queue);
  rnd_count("disable");
  rnd_write_ctrl(queue, 32'h0);
  host.idle(rnd.range(1, 4000));
  rnd_write_ctrl(queue, 32'h1);
endtask

// disable, wait for idle, settle everything and move the rings. Posted descriptors that were
// not dispatched are discarded by the DESC register writes.
task automatic rnd_move(int unsigned queue, string why);
  rsy_queue_state state = host.queues[queue];
  longint unsigned idle_cycle;
  bit [31:0] value;
  rnd_count(why);
  progress($sformatf("queue %0d: %0s", queue, why));
  rnd_write_ctrl(queue, 32'h0);
  rnd_wait_status(queue, RSY_QS_IDLE, "IDLE", idle_cycle);
  rnd_check_quiet(queue, "IDLE");
  rnd_serve(queue, 1);
  read_status(queue, value);
  if (value[5:4] != rq_halt_kind[queue])
    fail($sformatf("queue %0d: QSTATUS 0x%0h, halt bits expected %b", queue, value,
                   rq_halt_kind[queue]));
  if (rq_completion_aw[queue].size() != 0)
    fail($sformatf("queue %0d: %0d completion writes beyond DESC_HEAD at the move", queue,
                   rq_completion_aw[queue].size()));
  for (int i = 0; i < state.pending.size(); i++) begin
    if (rinfo[state.pending[i].tag].dispatched)
      fail($sformatf("queue %0d job %0d was dispatched and not completed at the move", queue,
                     state.pending[i].pointer));
    rinfo[state.pending[i].tag].discarded = 1;
    rnd_count("discarded");
  end
  state.pending.delete();
  for (longint unsigned a = 0; a < RSY_REC_BYTES * (64'd1 << state.cand_size_log2); a += 4) begin
    value = host.memory.read32(state.cand_base + a);
    if (value != POISON) begin
      fail($sformatf("queue %0d: candidate ring byte 0x%0h holds 0x%08h outside any record",
                     queue, a, value));
      break;
    end
  end
  rnd_drop_ranges(host.memory.read_errors, state.desc_base,
                  RSY_DESC_BYTES * (64'd1 << state.desc_size_log2));
  rnd_drop_ranges(host.memory.write_errors, state.desc_base,
                  RSY_DESC_BYTES * (64'd1 << state.desc_size_log2));
  rnd_drop_ranges(host.memory.write_errors, state.cand_base,
                  RSY_REC_BYTES * (64'd1 << state.cand_size_log2));
  begin
    int unsigned jobs = state.jobs;
    int unsigned records = state.records;
    rnd_setup_rings(queue);
    state.jobs = jobs;
    state.records = records;
  end
  read_status(queue, value);
  if (value[5:4] != 0) fail($sformatf("queue %0d: QSTATUS 0x%0h after the move", queue, value));
  host.idle(rnd.range(1, 1000));
  rnd_write_ctrl(queue, 32'h1);
endtask

// one queue's host: posts, serves, and now and then takes a control action
task automatic rnd_agent(int unsigned queue);
  bit [31:0] status;
  while (rq_posted[queue] < rq_budget[queue] || host.queues[queue].pending.size() > 0) begin
    int unsigned pick;
    host.idle(rnd.range(4, rq_delay_max[queue]));
    if (rq_halt_cycle[queue] != 0) begin
      read_status(queue, status);
      if (status[5:4] != 0 || cycles > rq_halt_cycle[queue] + 2000) begin
        rnd_move(queue, status[4] ? "halt on a descriptor error" : "halt on a completion error");
        continue;
      end
    end
    pick = rnd.range(0, 999);
    if (pick < 300) begin
      rnd_post(queue);
    end else if (pick < 970) begin
      rnd_serve(queue);
    end else if (pick < 978) begin
      rq_hold_until[queue] = cycles + rnd.range(1000, 30000);
      rnd_count("ring held");
    end else if (pick < 984) begin
      rnd_pause(queue);
    end else if (pick < 990) begin
      rnd_drain(queue);
    end else if (pick < 994) begin
      rnd_abort(queue);
    end else if (pick < 997) begin
      rnd_turnover(queue);
    end else if (host.queues[queue].pending.size() == 0 || rnd.percent(20)) begin
      rnd_move(queue, "ring move");
    end
  end
  rs_agents_done++;
endtask

// memory stalls at random times
task automatic rnd_memory();
  while (!rs_memory_stop) begin
    host.idle(rnd.range(200, 4000));
    case (rnd.range(0, 5))
      0: begin
        u_hbm.stall_reads(rnd.range(20, 1500));
        rnd_count("R stall");
      end
      1: begin
        u_hbm.b_latency_max = rnd.range(200, 1500);
        rnd_count("B stall");
      end
      2: u_hbm.b_latency_max = rnd.range(1, 40);
      3: u_hbm.w_ready_percent = rnd.range(10, 90);
      4: u_hbm.aw_ready_percent = rnd.range(20, 90);
      default: u_hbm.ar_ready_percent = rnd.range(30, 90);
    endcase
  end
  u_hbm.b_latency_max = 40;
endtask

// end checks

// a dispatch is allowed when the latest QCTRL write that had reached the scheduler enables the
// queue, and no halt of the ring came before it
function automatic void rnd_check_dispatch_rules();
  foreach (rdisp[d]) begin
    int unsigned queue = rdisp[d].queue;
    bit permitted = 0;
    bit [31:0] state = 0;
    bit near = 0;
    for (int i = 0; i < rq_ctrl_log[queue].size(); i++) begin
      if (rq_ctrl_log[queue][i].cycle + ABORT_REACH < rdisp[d].cycle)
        state = rq_ctrl_log[queue][i].value;
      else if (rq_ctrl_log[queue][i].cycle <= rdisp[d].cycle
               && rq_ctrl_log[queue][i].value[2:0] == 3'b001)
        near = 1;
    end
    permitted = (state[2:0] == 3'b001) || near;
    if (!permitted)
      fail($sformatf("queue %0d dispatched at cycle %0d with QCTRL 0x%0h", queue, rdisp[d].cycle,
                     state));
    for (int h = 0; h < rq_halt_log[queue].size(); h++)
      if (rq_halt_log[queue][h].epoch == rdisp[d].epoch
          && rq_halt_log[queue][h].cycle + ABORT_REACH < rdisp[d].cycle)
        fail($sformatf("queue %0d dispatched at cycle %0d after its ring halted at %0d", queue,
                       rdisp[d].cycle, rq_halt_log[queue][h].cycle));
  end
endfunction

function automatic longint unsigned previous_dispatch_before(int index, int unsigned queue);
  for (int e = index - 1; e >= 0; e--) if (rdisp[e].queue == queue) return rdisp[e].cycle;
  return 0;
endfunction

function automatic int unsigned rq_quantum_at(int unsigned queue, int unsigned epoch);
  return rq_quantum_log[queue][epoch-1];
endfunction

// the ring's free space at a cycle, from the completions and CAND_HEAD writes of the epoch
function automatic bit rnd_reserve_ok(int unsigned queue, int unsigned epoch, longint unsigned at,
                                      int unsigned quota);
  longint unsigned tail = 0;
  longint unsigned head = 0;
  longint unsigned reserved = 0;
  longint unsigned size = 0;
  foreach (rinfo[id]) begin
    if (rinfo[id].queue != queue || rinfo[id].epoch != epoch || !rinfo[id].dispatched) continue;
    if (!rinfo[id].settled) return 0;
    if (rinfo[id].completion_b <= at) tail += rinfo[id].records;
    else if (rinfo[id].dispatch_cycle < at) reserved += rjob[id].valid ? rjob[id].quota : 0;
  end
  for (int i = 0; i < rq_head_log[queue].size(); i++)
    if (rq_head_log[queue][i].epoch == epoch && rq_head_log[queue][i].cycle <= at)
      head = rq_head_log[queue][i].value;
  size = rq_cand_size_log[queue][epoch-1];
  return (64'd1 << size) >= (tail - head) + reserved + quota;
endfunction

// from the cycle a queue holds its descriptor and can reserve its quota, no other queue is
// dispatched twice before it, while its quantum covers the job and it has not been charged
function automatic void rnd_check_wait_bound();
  int previous[QUEUES];
  foreach (previous[q]) previous[q] = -1;
  foreach (rdisp[d]) begin
    int unsigned queue = rdisp[d].queue;
    int unsigned id = rdisp[d].id;
    longint unsigned start;
    longint unsigned ready = 0;
    longint unsigned last_ctrl = 0;
    longint unsigned window_end = rdisp[d].cycle;
    rsy_job job;
    rnd_info_t info;
    bit usable = 1;
    int unsigned others[QUEUES];
    if (!rinfo.exists(id)) continue;
    job = rjob[id];
    info = rinfo[id];
    if (previous[queue] >= 0 && rdisp[previous[queue]].epoch == rdisp[d].epoch)
      start = rdisp[previous[queue]].cycle;
    else start = rq_epoch_start[queue][rdisp[d].epoch-1];
    previous[queue] = d;
    if (rq_charged_from[queue] != 0 && rq_charged_from[queue] <= window_end) usable = 0;
    if (job.valid && rq_quantum_at(queue, rdisp[d].epoch) < job.nbins) usable = 0;
    for (int i = 0; i < rq_ctrl_log[queue].size(); i++)
      if (rq_ctrl_log[queue][i].cycle < window_end) begin
        if (rq_ctrl_log[queue][i].cycle > start) start = rq_ctrl_log[queue][i].cycle;
        last_ctrl = rq_ctrl_log[queue][i].cycle;
      end
    for (int i = 0; i < rq_head_log[queue].size(); i++)
      if (rq_head_log[queue][i].cycle < window_end && rq_head_log[queue][i].cycle > start)
        start = rq_head_log[queue][i].cycle;
    // the descriptor is held from its return after the previous dispatch and the last QCTRL
    // write, which may have discarded an earlier copy
    for (int i = 0; i < rq_desc_ok[queue].size(); i++) begin
      longint unsigned returned = rq_desc_ok[queue][i];
      if (ready == 0 && returned < window_end && returned > last_ctrl
          && previous_dispatch_before(d, queue) < returned)
        ready = returned;
    end
    if (ready == 0) usable = 0;
    if (ready > start) start = ready;
    if (usable && job.valid && !rnd_reserve_ok(queue, rdisp[d].epoch, start, job.quota)) usable = 0;
    if (!usable) begin
      rs_skipped_windows++;
      continue;
    end
    rs_windows++;
    foreach (others[q]) others[q] = 0;
    foreach (rdisp[e])
      if (rdisp[e].cycle > start + RND_READY_SLACK && rdisp[e].cycle < window_end
          && rdisp[e].queue != queue)
        others[rdisp[e].queue]++;
    foreach (others[q])
      if (others[q] > 1)
        fail($sformatf("queue %0d was ready from cycle %0d and dispatched at %0d, queue %0d was dispatched %0d times meanwhile",
                       queue, start, window_end, q, others[q]));
  end
endfunction

// With the filter a fixed number of cycles behind the peak units, every interval of a queue
// accepts at most QUOTA_INTERVAL records and drops by that quota only once it is used up. The
// offset is searched as in quota_interval.
function automatic void rnd_check_intervals();
  for (int unsigned queue = 0; queue < QUEUES; queue++) begin
    int found = -1000;
    if (!rq_interval_on[queue]) continue;
    if (rq_interval_unknown[queue]) begin
      rnd_count("interval check left out after a lost completion");
      continue;
    end
    for (int delta = -8; delta <= 24 && found == -1000; delta++) begin
      bit holds = 1;
      longint window = -1;
      int unsigned count = 0;
      int unsigned position[int];
      foreach (rnd_hits[i]) begin
        int index = rnd_hits[i].index;
        int unsigned id = rdisp[index].id;
        rnd_verdict_t verdict = VERDICT_NONE;
        longint slot_window;
        if (rdisp[index].queue != queue) continue;
        if (!position.exists(index)) position[index] = 0;
        if (rnd_verdicts.exists(id) && position[index] < rnd_verdicts[id].size())
          verdict = rnd_verdicts[id][position[index]];
        position[index]++;
        slot_window = (longint'(rnd_hits[i].cycle) + delta - longint'(rnd_interval_written))
            / longint'(rnd_interval);
        if (slot_window != window) begin
          window = slot_window;
          count = 0;
        end
        if (verdict == VERDICT_ACCEPTED) begin
          if (count >= rq_interval_quota[queue]) holds = 0;
          count++;
        end else if (verdict == VERDICT_INTERVAL && count < rq_interval_quota[queue]) begin
          holds = 0;
        end
        if (!holds) break;
      end
      if (holds) found = delta;
    end
    if (found == -1000)
      fail($sformatf("queue %0d: no filter offset makes every interval of %0d cycles keep its quota of %0d and drop only past it",
                     queue, rnd_interval, rq_interval_quota[queue]));
    else rnd_count("interval quota checked");
  end
endfunction

task automatic rnd_final_checks();
  bit [31:0] value;
  foreach (host.queues[q]) begin
    rsy_queue_state state = host.queues[q];
    bit [31:0] low;
    bit [31:0] high;
    if (state.pending.size() != 0)
      fail($sformatf("queue %0d: %0d jobs never completed", q, state.pending.size()));
    if (rq_completion_aw[q].size() != 0)
      fail($sformatf("queue %0d: %0d completion writes beyond the completed jobs", q,
                     rq_completion_aw[q].size()));
    host.apb.read_expect(queue_register(q, RSY_QR_DESC_HEAD), state.desc_head, "DESC_HEAD");
    host.apb.read_expect(queue_register(q, RSY_QR_CAND_TAIL), state.cand_tail, "CAND_TAIL");
    host.apb.read_ok(queue_register(q, RSY_QR_JOBS), value);
    if (value < rt_jobs[q] || value > rt_jobs[q] + rt_lost[q])
      fail($sformatf("queue %0d: JOBS %0d, expected %0d to %0d", q, value, rt_jobs[q],
                     rt_jobs[q] + rt_lost[q]));
    host.apb.read_expect(queue_register(q, RSY_QR_RECORDS), rt_records[q], "RECORDS");
    host.apb.read_ok(queue_register(q, RSY_QR_DROP_SPECTRUM), value);
    if (value < rt_drop_spectrum[q] || value > rt_drop_spectrum[q] + rt_drop_slack[q])
      fail($sformatf("queue %0d: DROP_SPECTRUM %0d, expected %0d to %0d", q, value,
                     rt_drop_spectrum[q], rt_drop_spectrum[q] + rt_drop_slack[q]));
    host.apb.read_ok(queue_register(q, RSY_QR_DROP_INTERVAL), value);
    if (value < rt_drop_interval[q] || value > rt_drop_interval[q] + rt_drop_slack[q])
      fail($sformatf("queue %0d: DROP_INTERVAL %0d, expected %0d to %0d", q, value,
                     rt_drop_interval[q], rt_drop_interval[q] + rt_drop_slack[q]));
    host.apb.read_ok(queue_register(q, RSY_QR_BINS_LO), low);
    host.apb.read_ok(queue_register(q, RSY_QR_BINS_HI), high);
    if ({high, low} < rt_bins[q] || {high, low} > rt_bins[q] + rt_bins_slack[q])
      fail($sformatf("queue %0d: BINS %0d, expected %0d to %0d", q, {high, low}, rt_bins[q],
                     rt_bins[q] + rt_bins_slack[q]));
    host.apb.read_ok(queue_register(q, RSY_QR_READ_ERRORS), value);
    if (value < rt_read_errors[q] || value > rt_read_errors[q] + rt_read_error_slack[q])
      fail($sformatf("queue %0d: READ_ERRORS %0d, expected %0d to %0d", q, value,
                     rt_read_errors[q], rt_read_errors[q] + rt_read_error_slack[q]));
    host.apb.read_expect(queue_register(q, RSY_QR_WRITE_ERRORS), u_hbm.error_responses[q],
                         "WRITE_ERRORS");
    read_status(q, value);
    if (value[RSY_QS_BUSY] || value[5:4] != 0)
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
endtask

task automatic test_random_queues();
  int unsigned interval = 0;
  int unsigned jobs = plusarg_int("RANDOM_JOBS", QUEUES == 8 ? 12 : 20);
  rnd = new(seed, 11);
  begin_queue_test(plusarg_int("CYCLES", 4000000));
  rnd_active = 1;
  foreach (rq_epoch[q]) begin
    rq_epoch[q] = 0;
    rq_budget[q] = rnd.range(jobs / 2, jobs * 3 / 2);
    rq_posted[q] = 0;
    rq_hold_until[q] = 0;
    rq_delay_max[q] = rnd.percent(30) ? rnd.range(500, 3000) : rnd.range(20, 300);
    rq_last_abort[q] = 0;
    rq_charged_from[q] = 0;
    rq_last_aw[q] = 0;
    rq_desc_outstanding[q] = 0;
    rq_desc_beat_error[q] = 0;
  end

  // per-interval quota on some queues
  if (rnd.percent(50)) interval = rnd.range(64, 4096);
  foreach (rq_epoch[q]) begin
    int unsigned quota = rnd.percent(40) ? rnd.range(1, 64) : 0;
    rq_interval_on[q] = interval != 0 && quota != 0;
    rq_interval_quota[q] = quota;
    rq_interval_unknown[q] = 0;
    if (quota != 0) host.apb.write_ok(queue_register(q, RSY_QR_QUOTA_INTERVAL), quota);
  end
  if (interval != 0) host.apb.write_ok(RSY_REG_INTERVAL, interval);
  rnd_interval_written = cycles;
  rnd_interval = interval;

  foreach (rq_epoch[q]) begin
    rnd_setup_rings(q);
    rnd_write_ctrl(q, 32'h1);
  end
  $display("%0s: %0d queues, interval %0d, budgets %p", test_name, QUEUES, interval, rq_budget);

  fork
    rnd_memory();
  join_none
  for (int q = 0; q < QUEUES; q++) begin
    fork
      automatic int unsigned queue = q;
      rnd_agent(queue);
    join_none
  end
  wait (rs_agents_done == QUEUES);
  rs_memory_stop = 1;

  // the bursts of a cut job may still be draining after its completion
  for (int q = 0; q < QUEUES; q++) begin
    longint unsigned when;
    rnd_wait_status(q, RSY_QS_BUSY, "BUSY clear", when, 0);
  end
  host.idle(100);

  rnd_final_checks();
  rnd_check_dispatch_rules();
  rnd_check_wait_bound();
  rnd_check_intervals();
  check_spectrum_reads();
  check_read_counters();
  require(host.jobs_checked > 0, "no job was checked");
  require(rs_windows > 0, "no dispatch was in a window the wait bound applies to");
  $display("%0s: %0d jobs and %0d records checked in %0d cycles", test_name, host.jobs_checked,
           host.records_checked, cycles);
  $display("%0s: status OK %0d, INVALID %0d, READ_ERROR %0d, WRITE_ERROR %0d, ABORTED %0d, lost %0d",
           test_name, rs_status[0], rs_status[1], rs_status[2], rs_status[3], rs_status[4],
           rs_status[7]);
  begin
    longint unsigned drops[2] = '{0, 0};
    foreach (rt_drop_spectrum[q]) begin
      drops[0] += rt_drop_spectrum[q];
      drops[1] += rt_drop_interval[q];
    end
    $display("%0s: %0d records dropped per spectrum and %0d per interval, %0d cut jobs", test_name,
             drops[0], drops[1], cut_jobs.size());
  end
  foreach (rs_events[name]) $display("%0s: %0s %0d", test_name, name, rs_events[name]);
  $display("%0s: shortest time between the charges of two jobs of one slot %0d cycles", test_name,
           rnd_charge_gap);
  $display("%0s: wait bound checked on %0d dispatches, %0d not in a checkable window", test_name,
           rs_windows, rs_skipped_windows);
  rnd_active = 0;
endtask

task automatic run_random_test(string name, output bit found);
  found = 1;
  case (name)
    "random_queues": test_random_queues();
    default: found = 0;
  endcase
endtask

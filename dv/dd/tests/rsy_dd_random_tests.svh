// random job stream with errors, aborts, ENABLE changes, halts and resets, included at the end
// of rsy_dd_error_tests.svh

localparam int unsigned FAULT_NONE = 0;
localparam int unsigned FAULT_ROW = 1;
localparam int unsigned FAULT_TABLE = 2;
localparam int unsigned FAULT_WRITE = 3;
localparam int unsigned FAULT_DESC = 4;
localparam int unsigned FAULT_RECORD = 5;
localparam int unsigned FAULT_INVALID = 6;
localparam int unsigned FAULT_KINDS = 7;

localparam int unsigned ACTION_NONE = 0;
localparam int unsigned ACTION_ABORT = 1;
localparam int unsigned ACTION_ENABLE = 2;
localparam int unsigned ACTION_RESET = 3;

localparam bit [15:0] FAULT_FILL = 16'hc3a5;

typedef struct {
  rsy_dd_tb_pkg::rsy_dd_job job;
  int unsigned kind;
  bit read_error;
} fault_entry_t;

typedef struct {
  longint unsigned offer;
  longint unsigned last;
  longint unsigned address;
} fault_desc_error_t;

fault_entry_t fault_entries[$];
bit fault_watch = 0;

// port events since the last reset, by cycle
longint unsigned fault_apb_cycle = 0;
longint unsigned fault_aborts[$];
longint unsigned fault_desc_accepts[$];
longint unsigned fault_desc_slots[$];
fault_desc_error_t fault_desc_errors[$];
longint unsigned fault_row_address[128];
longint unsigned fault_table_addresses[$];
longint unsigned fault_desc_offer = 0;
bit fault_desc_failed = 0;
bit fault_desc_waiting = 0;

// books of the interrupt and halt bits
longint unsigned fault_ring_write = 0;
longint unsigned fault_irq_clear = 0;
longint unsigned fault_completions_at_clear = 0;
longint unsigned fault_record_errors[$];
bit fault_abort_done = 0;
bit fault_error_known = 1;
bit fault_error_seen = 0;
int unsigned fault_done_count = 0;
bit [3:0] fault_irq_mask = 0;
int unsigned fault_ring_log2 = 3;

// the cycles from the last output B to the completion AW and from an APB write's start to its
// PREADY, as last seen
longint unsigned fault_lag = 3;
longint unsigned fault_apb_lead = 2;

// saturations of jobs whose record never landed, settled against SAT_SAMPLES when idle
longint unsigned fault_sat_most = 0;
bit fault_sat_open = 0;
bit fault_sat_exact = 1;

// tallies for the summary
int unsigned fault_planned[FAULT_KINDS];
int unsigned fault_actions[4];
int unsigned fault_statuses[8];
int unsigned fault_halts = 0;
int unsigned fault_lost = 0;
int unsigned fault_booked = 0;
int unsigned fault_unread = 0;
int unsigned fault_refetched = 0;
int unsigned fault_dropped = 0;
int unsigned fault_early_enables = 0;
longint unsigned fault_posted = 0;
int fault_margins[$];

function automatic longint unsigned fault_find_address(longint unsigned address, bit from_table);
  foreach (monitor.order[i]) begin
    rsy_dd_job job = monitor.order[i];
    if (from_table) begin
      if (job.desc.use_table && address >= job.desc.table_base / DD_BEAT * DD_BEAT
          && address < job.desc.table_base + job.table_bytes())
        return i;
    end else if (address >= job.desc.in_base
                 && address < job.desc.in_base + input_bytes(job.desc)) begin
      return i;
    end
  end
  return '1;
endfunction

function automatic int fault_entry(rsy_dd_job job);
  for (int i = fault_entries.size() - 1; i >= 0; i--) if (fault_entries[i].job == job) return i;
  return -1;
endfunction

function automatic void fault_read_error(longint unsigned address, bit from_table);
  longint unsigned index = fault_find_address(address, from_table);
  int entry;
  if (index == '1) begin
    fail($sformatf("error response on %0s read 0x%0h of no posted job",
                   from_table ? "table" : "row", address));
    return;
  end
  entry = fault_entry(monitor.order[index]);
  if (entry >= 0) fault_entries[entry].read_error = 1;
endfunction

// a descriptor read of a job's slot. After an abort it is the job's second fetch, which
// forgets what its discarded first fetch read.
function automatic void fault_desc_accept(longint unsigned address);
  fault_desc_accepts.push_back(cycles);
  fault_desc_slots.push_back(address);
  foreach (monitor.order[i])
  if (monitor.order[i].slot == address) begin
    int entry = fault_entry(monitor.order[i]);
    if (monitor.order[i].table_reads.size() > 0) fault_refetched++;
    monitor.order[i].table_reads.delete();
    monitor.order[i].table_read_seen = 0;
    if (entry >= 0) fault_entries[entry].read_error = 0;
    break;
  end
endfunction

// a descriptor read that returned before an abort halts the ring, one still open at P is dropped
function automatic bit fault_desc_dropped(fault_desc_error_t error);
  foreach (fault_aborts[a])
  if (error.offer <= fault_aborts[a] + 2 && fault_aborts[a] <= error.last) return 1;
  return 0;
endfunction

always @(posedge clk) begin
  if (in_reset) begin
    fault_desc_waiting = 0;
    fault_desc_failed = 0;
    fault_table_addresses.delete();
  end else if (fault_watch) begin
    if (host_if.psel === 1'b1 && host_if.penable === 1'b1 && host_if.pready === 1'b1)
      fault_apb_cycle = cycles;

    if (axi_arvalid === 1'b1 && axi_arid == RSY_DD_DESC_ID && !fault_desc_waiting)
      fault_desc_offer = cycles;
    fault_desc_waiting = axi_arvalid === 1'b1 && axi_arready !== 1'b1
        && axi_arid == RSY_DD_DESC_ID;
    if (axi_arvalid === 1'b1 && axi_arready === 1'b1) begin
      if (axi_arid < RSY_DD_RD_TAGS) fault_row_address[axi_arid] = axi_araddr;
      else if (axi_arid == RSY_DD_TABLE_ID) fault_table_addresses.push_back(axi_araddr);
      else if (axi_arid == RSY_DD_DESC_ID) fault_desc_accept(axi_araddr);
    end

    if (axi_rvalid === 1'b1 && axi_rready === 1'b1) begin
      if (axi_rid < RSY_DD_RD_TAGS) begin
        if (axi_rresp != RSY_DD_RESP_OKAY) fault_read_error(fault_row_address[axi_rid], 0);
      end else if (axi_rid == RSY_DD_TABLE_ID) begin
        if (fault_table_addresses.size() == 0) begin
          fail("table beat with no table read open");
        end else begin
          if (axi_rresp != RSY_DD_RESP_OKAY) fault_read_error(fault_table_addresses[0], 1);
          if (axi_rlast === 1'b1) void'(fault_table_addresses.pop_front());
        end
      end else if (axi_rid == RSY_DD_DESC_ID) begin
        if (axi_rresp != RSY_DD_RESP_OKAY) fault_desc_failed = 1;
        if (axi_rlast === 1'b1) begin
          if (fault_desc_failed) begin
            fault_desc_errors.push_back('{fault_desc_offer, cycles, monitor.desc_open_address});
            if (fault_desc_dropped(fault_desc_errors[$])) fault_dropped++;
          end
          fault_desc_failed = 0;
        end
      end
    end
  end
end

// the halts the events since the ring registers were written call for
function automatic bit fault_halt_desc_expected(output longint unsigned address);
  foreach (fault_desc_errors[i])
  if (fault_desc_errors[i].last > fault_ring_write
      && !fault_desc_dropped(fault_desc_errors[i])) begin
    address = fault_desc_errors[i].address;
    return 1;
  end
  return 0;
endfunction

function automatic bit fault_halt_completion_expected();
  foreach (fault_record_errors[i]) if (fault_record_errors[i] > fault_ring_write) return 1;
  return 0;
endfunction

function automatic bit fault_halt_since_clear();
  foreach (fault_desc_errors[i])
  if (fault_desc_errors[i].last > fault_irq_clear && !fault_desc_dropped(fault_desc_errors[i]))
    return 1;
  foreach (fault_record_errors[i]) if (fault_record_errors[i] > fault_irq_clear) return 1;
  return 0;
endfunction

// the job was running at an abort when its descriptor was not read again after P, and it
// completes ABORTED when its completion AW was first offered after P + 2
function automatic bit fault_aborted(rsy_dd_job job);
  foreach (fault_aborts[a]) begin
    longint unsigned p = fault_aborts[a];
    bit fetched_again = 0;
    if (!job.record_offered || job.record_offer <= p + 2) continue;
    foreach (fault_desc_accepts[d])
    if (fault_desc_slots[d] == job.slot && fault_desc_accepts[d] > p
        && fault_desc_accepts[d] < job.record_offer)
      fetched_again = 1;
    if (!fetched_again) return 1;
  end
  return 0;
endfunction

// A write error and RANGE in one job leave the status to the order in which the two stops
// reach the job unit, because a job stopped by the write error never reaches the RANGE check,
// so both are accepted there. Every other status follows from the port events alone.
function automatic bit [7:0] fault_allowed(rsy_dd_job job);
  int entry = fault_entry(job);
  bit write_error = 0;
  bit [7:0] own;
  foreach (job.out_resps[i]) if (job.out_resps[i] != RSY_DD_RESP_OKAY) write_error = 1;
  if (job.model.rule != 0) own = 8'(1) << RSY_DD_ST_INVALID;
  else if (entry >= 0 && fault_entries[entry].read_error) own = 8'(1) << RSY_DD_ST_READ_ERROR;
  else if (job.model.status == RSY_DD_ST_RANGE)
    own = (8'(1) << RSY_DD_ST_RANGE) | (write_error ? 8'(1) << RSY_DD_ST_WRITE_ERROR : 8'(0));
  else own = 8'(1) << (write_error ? RSY_DD_ST_WRITE_ERROR : RSY_DD_ST_OK);
  if (fault_aborted(job)) return 8'(1) << RSY_DD_ST_ABORTED;
  return own;
endfunction

// one job past DESC_HEAD, against the status its faults allow
function automatic void fault_settle(rsy_dd_job job);
  bit [7:0] allowed = fault_allowed(job);
  fault_booked++;
  fault_done_count++;
  foreach (fault_aborts[a])
  if (job.record_offered && job.record_offer + 8 > fault_aborts[a]
      && job.record_offer < fault_aborts[a] + 8)
    fault_margins.push_back(int'(job.record_offer) - int'(fault_aborts[a]));
  if (job.output_b_seen && job.record_offered) fault_lag = job.record_offer - job.last_output_b;
  if (!job.record_done) begin
    fail($sformatf("%0s: DESC_HEAD passed it before its record's B", job.name));
    return;
  end

  // a record answered with an error was not stored, so its status is never read back
  if (job.record_resp != RSY_DD_RESP_OKAY) begin
    int entry = fault_entry(job);
    if (entry < 0 || fault_entries[entry].kind != FAULT_RECORD)
      fail($sformatf("%0s: error B on a completion record with no error planned", job.name));
    fault_record_errors.push_back(job.record_b);
    fault_unread++;
    job.checked = 1;
    host.completed.push_back(job);
    host.jobs++;
    host.out_samples += job.out_beats * DD_S;
    fault_sat_most += job.model.saturated();
    fault_sat_open = 1;
    if (job.model.rule == 0 && job.out_beats * DD_S != job.model.samples_written())
      fault_sat_exact = 0;
    if (allowed != 8'(1) << RSY_DD_ST_OK && (allowed & 8'(1) << RSY_DD_ST_OK) != 0)
      fault_error_known = 0;
    else if (allowed != 8'(1) << RSY_DD_ST_OK) fault_error_seen = 1;
    if (allowed == 8'(1) << RSY_DD_ST_OK) host.check_memory(job);
    else if (job.model.rule == 0) void'(check_stopped_output(job, FAULT_FILL));
    return;
  end

  job.allowed_status = allowed;
  host.check_job(job);
  fault_statuses[job.status]++;
  if (job.status != RSY_DD_ST_OK) fault_error_seen = 1;
  if (job.status != RSY_DD_ST_OK && job.model.rule == 0)
    void'(check_stopped_output(job, FAULT_FILL));
endfunction

task automatic fault_book();
  bit [31:0] value;
  host.read_ok(RSY_DD_REG_DESC_HEAD, value);
  while (host.head != value[15:0]) begin
    if (host.pending.size() == 0) begin
      fail($sformatf("DESC_HEAD %0d passes tail %0d", value[15:0], host.tail));
      break;
    end
    fault_settle(host.pending.pop_front());
    host.head++;
  end
endtask

task automatic fault_serve(output bit halted);
  bit [31:0] value;
  host.idle(host.poll_cycles);
  fault_book();
  host.read_ok(RSY_DD_REG_STATUS, value);
  halted = value[RSY_DD_STS_HALT_DESC] || value[RSY_DD_STS_HALT_COMPLETION];
endtask

// with nothing running: the interrupt bits since the last clear, the halt bits since the last
// ring write and the counters against the records
task automatic fault_quiet_check(string what);
  bit [31:0] value;
  bit [3:0] expected = 0;
  bit [3:0] care = 4'hf;
  longint unsigned desc_address;
  longint unsigned wide;
  bit halt_desc;
  bit halt_completion;
  fault_book();
  require(monitor.completions - fault_completions_at_clear == fault_done_count, $sformatf(
          "%0s: %0d completion records acknowledged, %0d passed by DESC_HEAD", what,
          monitor.completions - fault_completions_at_clear, fault_done_count));
  expected[RSY_DD_IRQ_DONE] = fault_done_count > 0;
  expected[RSY_DD_IRQ_JOB_ERROR] = fault_error_seen;
  if (!fault_error_known && !fault_error_seen) care[RSY_DD_IRQ_JOB_ERROR] = 0;
  expected[RSY_DD_IRQ_HALT] = fault_halt_since_clear();
  expected[RSY_DD_IRQ_ABORT_DONE] = fault_abort_done;
  host.read_ok(RSY_DD_REG_IRQ_STATUS, value);
  if ((value[3:0] & care) != (expected & care) || value[31:4] != 0)
    fail($sformatf("%0s: IRQ_STATUS 0x%0h, expected 0x%0h", what, value, expected));
  require(irq === |(value[3:0] & fault_irq_mask), $sformatf(
          "%0s: irq %b with IRQ_STATUS 0x%0h and IRQ_ENABLE 0x%0h", what, irq, value,
          fault_irq_mask));
  host.write_ok(RSY_DD_REG_IRQ_STATUS, value);
  fault_irq_clear = cycles;
  fault_completions_at_clear = monitor.completions;
  fault_done_count = 0;
  fault_error_seen = 0;
  fault_error_known = 1;
  fault_abort_done = 0;
  repeat (2) @(posedge clk);
  require(irq === 1'b0, $sformatf("%0s: irq high after IRQ_STATUS was cleared", what));

  host.read_ok(RSY_DD_REG_STATUS, value);
  halt_desc = fault_halt_desc_expected(desc_address);
  halt_completion = fault_halt_completion_expected();
  require(value[RSY_DD_STS_HALT_DESC] == halt_desc, $sformatf(
          "%0s: STATUS 0x%02h, HALT_DESC expected %0b", what, value, halt_desc));
  require(value[RSY_DD_STS_HALT_COMPLETION] == halt_completion, $sformatf(
          "%0s: STATUS 0x%02h, HALT_COMPLETION expected %0b", what, value, halt_completion));

  host.read_expect(RSY_DD_REG_JOBS, 32'(host.jobs), {what, ": JOBS"});
  host.read_expect(RSY_DD_REG_READ_ERRORS, 32'(host.read_errors), {what, ": READ_ERRORS"});
  host.read_expect(RSY_DD_REG_WRITE_ERRORS, 32'(host.write_errors), {what, ": WRITE_ERRORS"});
  host.read64(RSY_DD_REG_OUT_SAMPLES_LO, wide);
  require(wide == host.out_samples && wide == monitor.out_w_beats * DD_S, $sformatf(
          "%0s: OUT_SAMPLES %0d, records give %0d, %0d output beats seen", what, wide,
          host.out_samples, monitor.out_w_beats));
  host.read64(RSY_DD_REG_SAT_SAMPLES_LO, wide);
  if (fault_sat_open) begin
    require(wide >= host.sat_samples && wide - host.sat_samples <= fault_sat_most, $sformatf(
            "%0s: SAT_SAMPLES %0d, records give %0d and unread records at most %0d more", what,
            wide, host.sat_samples, fault_sat_most));
    require(!fault_sat_exact || wide - host.sat_samples == fault_sat_most, $sformatf(
            "%0s: SAT_SAMPLES %0d, expected %0d", what, wide, host.sat_samples + fault_sat_most));
    host.sat_samples = wide;
    fault_sat_open = 0;
    fault_sat_most = 0;
    fault_sat_exact = 1;
  end else begin
    require(wide == host.sat_samples, $sformatf("%0s: SAT_SAMPLES %0d, records give %0d", what,
                                                wide, host.sat_samples));
  end
endtask

function automatic int unsigned fault_bursts(rsy_dd_job job, int unsigned kind);
  rsy_dd_burst_t bursts[$];
  case (kind)
    FAULT_ROW: for (int unsigned q = 0; q < job.model.groups_run(); q++)
      job.model.read_bursts(q, bursts);
    FAULT_TABLE: job.model.table_bursts(bursts);
    default: for (int unsigned q = 0; q < job.model.groups_run(); q++)
      job.model.write_bursts(q, bursts);
  endcase
  return bursts.size();
endfunction

// a job of the random stream and the fault it is given
function automatic rsy_dd_job fault_job(int n, output int unsigned kind);
  rsy_dd_job job;
  int unsigned pick = rnd.range(0, 99);
  if (rnd.percent(10)) begin
    int unsigned extra = rnd.range(1, 3);
    job = stop_job($sformatf("job %0d, RANGE", n), extra, BEAT_SAMPLES * rnd.range(1, 4),
                   rnd.range(0, (1 << extra) - 1));
  end else begin
    job = mixed_job($sformatf("job %0d", n));
  end
  kind = pick < 40 ? FAULT_NONE : pick < 52 ? FAULT_ROW : pick < 60 ? FAULT_TABLE
      : pick < 72 ? FAULT_WRITE : pick < 77 ? FAULT_DESC : pick < 82 ? FAULT_RECORD
      : pick < 92 ? FAULT_INVALID : FAULT_NONE;
  if (kind == FAULT_TABLE && !job.desc.use_table) kind = FAULT_ROW;
  if ((kind == FAULT_ROW || kind == FAULT_WRITE) && fault_bursts(job, kind) == 0) kind = FAULT_NONE;
  if (kind == FAULT_INVALID) begin
    rsy_dd_desc_t desc = break_rule(job.desc, rnd.range(1, RSY_DD_REF_RULES), rnd.range(0, 1));
    desc.tag = rnd.next();
    job = new($sformatf("job %0d, invalid", n), desc);
    if (job.model.rule == 0) fail($sformatf("%0s is valid", job.describe()));
  end else begin
    host.fill(job.desc.out_base, output_bytes(job.desc), {FAULT_FILL, FAULT_FILL});
  end
  return job;
endfunction

// the error is placed before the doorbell, on the job's own addresses
task automatic fault_post(rsy_dd_job job, int unsigned kind, bit doorbell);
  longint unsigned slot = host.desc_base + 64 * (host.tail % (1 << host.desc_size_log2));
  bit [1:0] resp = rnd.percent(50) ? SLVERR : DECERR;
  int error_beat = rnd.percent(50) ? -1 : 0;
  case (kind)
    FAULT_ROW:
    u_hbm.inject_read_error(rnd.range(1, fault_bursts(job, kind)), resp, error_beat, 0,
                            RSY_DD_RD_TAGS - 1, job.desc.in_base,
                            job.desc.in_base + input_bytes(job.desc));
    FAULT_TABLE:
    u_hbm.inject_read_error(rnd.range(1, fault_bursts(job, kind)), resp, error_beat,
                            RSY_DD_TABLE_ID, RSY_DD_TABLE_ID,
                            job.desc.table_base / DD_BEAT * DD_BEAT,
                            job.desc.table_base + job.table_bytes());
    FAULT_WRITE:
    u_hbm.inject_write_error(rnd.range(1, fault_bursts(job, kind)), resp, job.desc.out_base,
                             job.desc.out_base + output_bytes(job.desc));
    FAULT_DESC:
    u_hbm.inject_read_error(1, resp, error_beat, RSY_DD_DESC_ID, RSY_DD_DESC_ID, slot, slot + 64);
    FAULT_RECORD: u_hbm.inject_write_error(1, resp, slot, slot + 64);
    default: ;
  endcase
  fault_planned[kind]++;
  fault_entries.push_back('{job, kind, 0});
  host.post_descriptor(job, doorbell);
endtask

task automatic fault_start();
  start_engine(fault_ring_log2, 0);
  fault_ring_write = cycles;
  fault_irq_mask = rnd.next();
  host.use_irq = fault_irq_mask[RSY_DD_IRQ_DONE];
  host.write_ok(RSY_DD_REG_IRQ_ENABLE, 32'(fault_irq_mask));
endtask

// a halted ring: ENABLE off, idle, the jobs behind the halt checked as never run, the ring
// registers rewritten and those jobs posted again from index 0
task automatic fault_restart();
  rsy_dd_job left[$];
  bit [31:0] value;
  longint unsigned desc_address;
  fault_halts++;
  host.enable(0);
  wait_status(RSY_DD_STS_IDLE, 1, "halted ring");
  fault_quiet_check("halted ring");
  if (fault_halt_desc_expected(desc_address))
    require(host.pending.size() > 0 && host.pending[0].slot == desc_address, $sformatf(
            "descriptor read 0x%0h failed, DESC_HEAD stopped at %0d", desc_address, host.head));
  foreach (host.pending[i])
  require(host.pending[i].row_bursts == 0 && !host.pending[i].record_offered, $sformatf(
          "%0s ran behind a halt", host.pending[i].name));
  left = host.pending;
  u_hbm.clear_injections();
  forget_pending();
  host.setup_ring(fault_ring_log2);
  fault_ring_write = cycles;
  host.read_ok(RSY_DD_REG_STATUS, value);
  require(!value[RSY_DD_STS_HALT_DESC] && !value[RSY_DD_STS_HALT_COMPLETION], $sformatf(
          "ring registers rewritten, STATUS 0x%02h still halted", value));
  host.read_expect(RSY_DD_REG_DESC_HEAD, 0, "DESC_HEAD after the ring registers");
  host.read_expect(RSY_DD_REG_DESC_TAIL, 0, "DESC_TAIL after the ring registers");
  foreach (left[i]) begin
    rsy_dd_job copy = repost_copy(left[i], {left[i].name, ", again"});
    fault_entries.push_back('{copy, FAULT_NONE, 0});
    host.post_descriptor(copy, i == left.size() - 1);
  end
  host.enable(1);
endtask

task automatic fault_drain();
  bit halted;
  while (host.pending.size() > 0) begin
    fault_serve(halted);
    if (halted) fault_restart();
  end
endtask

// a point in the target job's traffic: now and then its last output B or its first completion
// AW offer, so that the record's AW falls on either side of P + 2, otherwise a random delay
// after its first row read
task automatic fault_wait_target(rsy_dd_job target);
  longint unsigned start = cycles;
  int unsigned mode = rnd.range(0, 9);
  if (mode < 3) begin
    int unsigned last = fault_bursts(target, FAULT_WRITE);
    longint unsigned b_cycle = 0;
    longint unsigned aim;
    while (!target.record_offered && (target.out_bursts.size() < last || last == 0
           || u_hbm.write_address.size() > 0) && cycles - start < 20000)
      @(posedge clk);
    foreach (u_hbm.responses[i])
    if (u_hbm.responses[i].ready_cycle > b_cycle) b_cycle = u_hbm.responses[i].ready_cycle;
    aim = b_cycle + (cycles - u_hbm.cycle) + fault_lag + rnd.range(0, 7);
    while (cycles + 4 + fault_apb_lead < aim) @(posedge clk);
  end else if (mode < 4) begin
    while (!target.record_offered && cycles - start < 20000) @(posedge clk);
  end else begin
    while (!target.row_read_seen && !target.record_offered && cycles - start < 20000)
      @(posedge clk);
    repeat (rnd.range(0, 400)) @(posedge clk);
  end
endtask

// now and then while a held table descriptor has its first table burst open, or while a
// descriptor read that will fail is open, so that the read is dropped and fetched again
task automatic fault_abort(rsy_dd_job batch[$], int unsigned kinds[$]);
  longint unsigned p;
  bit [31:0] value;
  longint unsigned start = cycles;
  rsy_dd_job held = null;
  rsy_dd_job refused = null;
  foreach (batch[j]) begin
    if (j > 0 && held == null && batch[j].desc.use_table && batch[j].model.rule == 0)
      held = batch[j];
    if (refused == null && kinds[j] == FAULT_DESC) refused = batch[j];
  end
  if (refused != null && rnd.percent(50)) begin
    bit open = 0;
    while (!open && cycles - start < 20000) begin
      @(posedge clk);
      #1;
      foreach (fault_desc_slots[d])
      if (fault_desc_slots[d] == refused.slot && fault_desc_accepts[d] >= fault_posted) open = 1;
    end
  end else if (held != null && rnd.percent(50)) begin
    while (!held.table_read_seen && !held.record_offered && cycles - start < 20000)
      @(posedge clk);
    repeat (rnd.range(0, 20)) @(posedge clk);
  end else begin
    fault_wait_target(batch[rnd.range(0, batch.size() - 1)]);
  end
  start = cycles;
  host.write_ok(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ABORT);
  #1;
  p = fault_apb_cycle;
  fault_apb_lead = p - start;
  fault_aborts.push_back(p);

  // ENABLE written while the abort is in progress takes effect when it completes, and can
  // clear STATUS.ABORT_DONE at once, so only the interrupt bit is awaited
  if (rnd.percent(25)) begin
    fault_early_enables++;
    host.enable(1);
    start = cycles;
    do begin
      host.read_ok(RSY_DD_REG_IRQ_STATUS, value);
      if (!value[RSY_DD_IRQ_ABORT_DONE]) host.idle(16);
    end while (!value[RSY_DD_IRQ_ABORT_DONE] && cycles - start < 20000);
    require(value[RSY_DD_IRQ_ABORT_DONE], "no ABORT_DONE after an abort with ENABLE written");
    fault_abort_done = 1;
    host.read_expect(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ENABLE, "CTRL after the abort");
    return;
  end
  wait_status(RSY_DD_STS_ABORT_DONE, 1, "abort");
  fault_abort_done = 1;
  host.read_expect(RSY_DD_REG_CTRL, 0, "CTRL after the abort");
  require(count_after(desc_offers, p + 2) == 0, "descriptor read offered after the abort");
  fault_quiet_check("abort");
  host.read_ok(RSY_DD_REG_STATUS, value);
  if (value[RSY_DD_STS_HALT_DESC] || value[RSY_DD_STS_HALT_COMPLETION]) begin
    fault_restart();
  end else begin
    host.enable(1);
    host.read_ok(RSY_DD_REG_STATUS, value);
    require(!value[RSY_DD_STS_ABORT_DONE], $sformatf("STATUS 0x%02h after ENABLE", value));
  end
endtask

task automatic fault_enable_gap(rsy_dd_job target);
  longint unsigned p;
  bit [31:0] value;
  fault_wait_target(target);
  host.enable(0);
  #1;
  p = fault_apb_cycle;
  if (rnd.percent(50)) begin
    wait_status(RSY_DD_STS_IDLE, 1, "ENABLE cleared");
    fault_quiet_check("ENABLE cleared");
  end else begin
    host.idle(rnd.range(0, 300));
  end
  require(count_after(desc_offers, p + 2) == 0, "descriptor read offered with ENABLE clear");
  host.read_ok(RSY_DD_REG_STATUS, value);
  if (value[RSY_DD_STS_HALT_DESC] || value[RSY_DD_STS_HALT_COMPLETION]) fault_restart();
  else host.enable(1);
endtask

// a reset at a random point of the traffic, then a fresh host over the same memory
task automatic fault_reset(rsy_dd_job target);
  longint unsigned next_address = host.next_address;
  int unsigned hold = rnd.range(2, 12);
  fault_wait_target(target);
  fault_book();
  fault_lost += host.pending.size();
  @(posedge clk);
  #(rnd.range(1, 2 * CLOCK_HALF - 1));
  rst_n = 0;
  repeat (hold) @(posedge clk);
  @(negedge clk);
  rst_n = 1;
  monitor = new();
  monitor.verbose = host.verbose;
  host = new(host_if, monitor, seed + fault_actions[ACTION_RESET]);
  host.verbose = monitor.verbose;
  host.next_address = next_address;
  u_hbm.clear_injections();
  fault_aborts.delete();
  fault_desc_accepts.delete();
  fault_desc_slots.delete();
  fault_desc_errors.delete();
  fault_record_errors.delete();
  desc_offers.delete();
  fault_irq_clear = 0;
  fault_completions_at_clear = 0;
  fault_done_count = 0;
  fault_error_seen = 0;
  fault_error_known = 1;
  fault_abort_done = 0;
  fault_sat_open = 0;
  fault_sat_most = 0;
  fault_sat_exact = 1;
  repeat (3) @(posedge clk);
  host.read_expect(RSY_DD_REG_CTRL, 0, "CTRL after reset");
  host.read_expect(RSY_DD_REG_STATUS, 1 << RSY_DD_STS_IDLE, "STATUS after reset");
  host.read_expect(RSY_DD_REG_DESC_HEAD, 0, "DESC_HEAD after reset");
  host.read_expect(RSY_DD_REG_JOBS, 0, "JOBS after reset");
  host.read_expect(RSY_DD_REG_IRQ_STATUS, 0, "IRQ_STATUS after reset");
  fault_ring_log2 = rnd.range(2, 4);
  fault_start();
endtask

task automatic test_random_faults();
  int unsigned count = plusarg_int("RANDOM_JOBS", 24);
  int unsigned made = 0;
  int unsigned resets_left = 1;
  if (rnd.percent(50)) busy_memory();
  else slow_memory();
  u_hbm.set_r_stalls(rnd.range(0, 40));
  u_hbm.set_ready(rnd.range(40, 100), rnd.range(40, 100), rnd.range(40, 100));
  fault_watch = 1;
  pair_watch = 1;
  fault_ring_log2 = rnd.range(2, 4);
  fault_start();
  while (made < count) begin
    rsy_dd_job batch[$];
    int unsigned kinds[$];
    int unsigned size = rnd.range(1, 4);
    int unsigned action = ACTION_NONE;
    int unsigned pick = rnd.range(0, 99);
    bit one_doorbell = rnd.percent(50);
    for (int unsigned n = 0; n < size && made < count; n++) begin
      int unsigned kind;
      batch.push_back(fault_job(made++, kind));
      kinds.push_back(kind);
    end
    fault_posted = cycles;
    foreach (batch[j]) fault_post(batch[j], kinds[j], !one_doorbell);
    if (one_doorbell) host.ring_doorbell();

    if (pick < 20) action = ACTION_ABORT;
    else if (pick < 38) action = ACTION_ENABLE;
    else if (pick < 42 && resets_left > 0) action = ACTION_RESET;
    fault_actions[action]++;
    case (action)
      ACTION_ABORT: fault_abort(batch, kinds);
      ACTION_ENABLE: fault_enable_gap(batch[rnd.range(0, batch.size() - 1)]);
      ACTION_RESET: begin
        resets_left--;
        fault_reset(batch[rnd.range(0, batch.size() - 1)]);
      end
      default: ;
    endcase
    fault_drain();
  end

  fault_quiet_check("end");
  host.final_checks();
  pair_watch = 0;
  fault_watch = 0;
  require(fault_booked > 0, "no job was checked");
  $display("%0s: %0d jobs made, %0d checked, %0d with unread records, %0d lost at a reset",
           test_name, made, fault_booked, fault_unread, fault_lost);
  $display("%0s: planned %0d none, %0d row, %0d table, %0d write, %0d descriptor, %0d record, %0d invalid; %0d injected",
           test_name, fault_planned[FAULT_NONE], fault_planned[FAULT_ROW],
           fault_planned[FAULT_TABLE], fault_planned[FAULT_WRITE], fault_planned[FAULT_DESC],
           fault_planned[FAULT_RECORD], fault_planned[FAULT_INVALID], u_hbm.injected_errors);
  $display("%0s: %0d aborts, %0d ENABLE gaps, %0d resets, %0d halts, %0d descriptors fetched again after a table read, %0d descriptor errors dropped by an abort",
           test_name, fault_actions[ACTION_ABORT], fault_actions[ACTION_ENABLE],
           fault_actions[ACTION_RESET], fault_halts, fault_refetched, fault_dropped);
  $display("%0s: %0d aborts with ENABLE written before ABORT_DONE", test_name,
           fault_early_enables);
  $display("%0s: statuses %0d OK, %0d INVALID, %0d RANGE, %0d READ_ERROR, %0d WRITE_ERROR, %0d ABORTED",
           test_name, fault_statuses[RSY_DD_ST_OK], fault_statuses[RSY_DD_ST_INVALID],
           fault_statuses[RSY_DD_ST_RANGE], fault_statuses[RSY_DD_ST_READ_ERROR],
           fault_statuses[RSY_DD_ST_WRITE_ERROR], fault_statuses[RSY_DD_ST_ABORTED]);
  if (fault_margins.size() > 0) begin
    string line = "";
    foreach (fault_margins[i]) line = {line, $sformatf(" %0d", fault_margins[i])};
    $display("%0s: completion AW offers near an abort, cycles after P:%0s", test_name, line);
  end
endtask

// error, abort and reset tests, included in the body of rsy_dd_tb

localparam bit [1:0] SLVERR = RSY_DD_RESP_SLVERR;
localparam bit [1:0] DECERR = RSY_DD_RESP_DECERR;
localparam longint unsigned SPARE_SPAN = 64'h1_0000_0000;

// port events, by cycle
longint unsigned abort_writes[$];
longint unsigned status_clears[$];
longint unsigned desc_offers[$];
bit ar_offer_waiting = 0;

always @(posedge clk) begin
  if (in_reset) begin
    ar_offer_waiting = 0;
  end else begin
    if (host_if.psel === 1'b1 && host_if.penable === 1'b1 && host_if.pready === 1'b1
        && host_if.pwrite === 1'b1) begin
      if (host_if.paddr[15:2] == RSY_DD_REG_CTRL[15:2] && host_if.pwdata[RSY_DD_CTRL_ABORT])
        abort_writes.push_back(cycles);
      if (host_if.paddr[15:2] == RSY_DD_REG_IRQ_STATUS[15:2]) status_clears.push_back(cycles);
    end
    if (axi_arvalid === 1'b1 && !ar_offer_waiting && axi_arid == RSY_DD_DESC_ID)
      desc_offers.push_back(cycles);
    ar_offer_waiting = axi_arvalid === 1'b1 && axi_arready !== 1'b1;
  end
end

// a job's start, from its completion record: the first offer of the record's AW less the cycles
// the record gives
function automatic longint unsigned start_of(rsy_dd_job job);
  bit [31:0] count = job.checked ? job.record[RSY_DD_CW_CYCLES]
      : host.memory.read32(job.slot + 4 * RSY_DD_CW_CYCLES);
  return job.record_offer - count;
endfunction

// jobs that must not start inside a window of cycles, checked once their records are in
longint unsigned quiet_from[$];
longint unsigned quiet_to[$];
string quiet_what[$];

function automatic void no_start_between(longint unsigned from, longint unsigned to,
                                         string what);
  quiet_from.push_back(from);
  quiet_to.push_back(to);
  quiet_what.push_back(what);
endfunction

function automatic void check_quiet_windows();
  foreach (host.completed[j])
  foreach (quiet_from[w])
  if (host.completed[j].record_done && start_of(host.completed[j]) > quiet_from[w]
      && start_of(host.completed[j]) <= quiet_to[w])
    fail($sformatf("%0s: %0s started in cycle %0d, %0d cycles after %0d", quiet_what[w],
                   host.completed[j].name, start_of(host.completed[j]),
                   start_of(host.completed[j]) - quiet_from[w], quiet_from[w]));
  quiet_from.delete();
  quiet_to.delete();
  quiet_what.delete();
endfunction

// Stops at the port, for the oldest job not completed. It stops in cycle X after the first error
// beat of its row or own table bursts (E + 3), the first error B of its output bursts (E + 2) or
// the PREADY of an ABORT write (P + 3). No output AW is first offered from X on, no row or table
// AR after X (after X - 1 for a table error), and the record AW is first offered in the latest of
// X + 1, the last R beat of its reads + 4 and the B of its last output burst + 2, without X + 1
// when every output burst was offered before X. Output data waiting for its AW at the stop may
// delay the record by up to STOP_DRAIN cycles, and such data need not show at the ports, so the
// exact cycle is checked only for a job that offered every output burst before X with no output
// AW held or write limit reached in the STOP_DRAIN cycles before it, and the bound otherwise. An
// aborted job that was only held is fetched again, which ends the rule for it.
localparam int unsigned STOP_READ = 0;
localparam int unsigned STOP_WRITE = 1;
localparam int unsigned STOP_ABORT = 2;
localparam int unsigned STOP_AFTER[3] = '{3, 2, 3};
localparam int unsigned STOP_DRAIN = (RSY_DD_R == 16) ? 32 : 64;

rsy_dd_tb_pkg::rsy_dd_job stop_owner = null;
bit stop_known = 0;
int unsigned stop_kind;
longint unsigned stop_trigger;
longint unsigned stop_ar_limit;
longint unsigned stop_aw_limit;
longint unsigned stop_counts[3];
longint unsigned stop_late_reads = 0;
longint unsigned stop_late_writes = 0;
bit stop_ar_waiting = 0;
bit stop_aw_waiting = 0;
bit stop_aw_records[$];
longint unsigned stop_table_addresses[$];
int unsigned stop_verbose = 0;

// the owner's first error beat, first error B and last row AR, 0 when none
longint unsigned owner_read_error = 0;
longint unsigned owner_write_error = 0;
longint unsigned owner_last_row_ar = 0;

// the owner's last R beat, last output B, output AWs offered and the cycle of its stop
longint unsigned owner_last_r = 0;
longint unsigned owner_last_b = 0;
int unsigned owner_aw_offers = 0;
int unsigned owner_aw_before_stop = 0;
longint unsigned stop_cycle_x;
longint unsigned stop_records_checked = 0;
longint unsigned stop_records_bounded = 0;

// the last cycle an output AW was held or every write slot was taken, and the writes open
longint unsigned owner_out_held = 0;
int unsigned stop_writes_open = 0;

function automatic void stop_at(int unsigned kind, longint unsigned cycle, bit from_table = 0);
  if (stop_known && stop_cycle_x <= cycle + STOP_AFTER[kind]) return;
  if (!stop_known) stop_counts[kind]++;
  stop_known = 1;
  stop_kind = kind;
  stop_trigger = cycle;
  stop_cycle_x = cycle + STOP_AFTER[kind];
  stop_ar_limit = stop_cycle_x - from_table;
  stop_aw_limit = stop_cycle_x - 1;
  if (stop_verbose > 0)
    $display("[%0d] stop rule: %0s stops by event %0d", cycle, stop_owner.name, kind);
endfunction

always @(posedge clk) begin
  automatic rsy_dd_job job = (monitor != null && monitor.order.size() > 0) ? monitor.order[0]
      : null;
  automatic bit table_mine = 0;
  automatic bit table_own = 0;
  automatic bit record_b = 0;
  if (in_reset) begin
    stop_owner = null;
    stop_known = 0;
    stop_ar_waiting = 0;
    stop_aw_waiting = 0;
    stop_aw_records.delete();
    stop_table_addresses.delete();
    stop_writes_open = 0;
  end else begin
    // table beats return in AR order, and write responses in AW order
    if (axi_rvalid === 1'b1 && axi_rready === 1'b1 && axi_rid == RSY_DD_TABLE_ID
        && stop_table_addresses.size() > 0) begin
      table_mine = job != null && job.holds_table_read(stop_table_addresses[0], 1);
      table_own = table_mine && job.row_read_seen;
      if (axi_rlast === 1'b1) void'(stop_table_addresses.pop_front());
    end
    if (axi_arvalid === 1'b1 && axi_arready === 1'b1 && axi_arid == RSY_DD_TABLE_ID)
      stop_table_addresses.push_back(axi_araddr);
    if (axi_bvalid === 1'b1 && axi_bready === 1'b1 && stop_aw_records.size() > 0)
      record_b = stop_aw_records.pop_front();
    if (axi_awvalid === 1'b1 && axi_awready === 1'b1)
      stop_aw_records.push_back(job != null && axi_awaddr == job.slot);

    if (job == null) begin
      stop_owner = null;
      stop_known = 0;
    end else begin
      if (job != stop_owner) begin
        stop_owner = job;
        stop_known = 0;
        owner_read_error = 0;
        owner_write_error = 0;
        owner_last_row_ar = 0;
        owner_last_r = 0;
        owner_last_b = 0;
        owner_aw_offers = 0;
        owner_aw_before_stop = 0;
        owner_out_held = 0;
      end
      if (axi_awvalid === 1'b1 && axi_awaddr != job.slot
          && (axi_awready !== 1'b1 || stop_writes_open >= RSY_DD_WR_OUTSTANDING))
        owner_out_held = cycles;
      if (axi_arvalid === 1'b1 && axi_arid < RSY_DD_RD_TAGS) owner_last_row_ar = cycles;

      // a refetch after an abort, or the record, ends the rule
      if (stop_known && stop_kind == STOP_ABORT && axi_arvalid === 1'b1 && !stop_ar_waiting
          && axi_arid == RSY_DD_DESC_ID && axi_araddr == job.slot && cycles > stop_trigger + 2)
        stop_known = 0;

      // offers past the rule
      if (stop_known && axi_arvalid === 1'b1 && !stop_ar_waiting && cycles > stop_ar_limit
          && (axi_arid < RSY_DD_RD_TAGS || axi_arid == RSY_DD_TABLE_ID
          && job.holds_table_read(axi_araddr, axi_arlen + 1))) begin
        stop_late_reads++;
        fail($sformatf("%0s: %0s AR 0x%0h first offered %0d cycles after the stop's event in %0d",
                       job.name, axi_arid == RSY_DD_TABLE_ID ? "table" : "row", axi_araddr,
                       cycles - stop_trigger, stop_trigger));
      end
      if (stop_known && axi_awvalid === 1'b1 && !stop_aw_waiting && axi_awaddr != job.slot
          && cycles > stop_aw_limit) begin
        stop_late_writes++;
        fail($sformatf("%0s: output AW 0x%0h first offered %0d cycles after the stop's event in %0d",
                       job.name, axi_awaddr, cycles - stop_trigger, stop_trigger));
      end
      if (axi_awvalid === 1'b1 && !stop_aw_waiting && axi_awaddr == job.slot) begin
        if (stop_known && cycles >= stop_cycle_x) begin
          automatic longint unsigned expected = 0;
          automatic rsy_dd_burst_t bursts[$];
          for (int unsigned q = 0; q < job.model.groups_run(); q++) job.model.write_bursts(q, bursts);
          if (owner_aw_before_stop < bursts.size()) expected = stop_cycle_x + 1;
          if (owner_last_r != 0 && owner_last_r + 4 > expected) expected = owner_last_r + 4;
          if (owner_last_b != 0 && owner_last_b + 2 > expected) expected = owner_last_b + 2;
          stop_records_checked++;
          if (owner_aw_before_stop < bursts.size()
              || owner_out_held != 0 && owner_out_held + STOP_DRAIN >= stop_cycle_x) begin
            stop_records_bounded++;
            if (cycles < expected || cycles > expected + STOP_DRAIN)
              fail($sformatf("%0s: record AW first offered in %0d, expected %0d to %0d with output that may wait at the stop (stop %0d, last R beat %0d, last output B %0d)",
                             job.name, cycles, expected, expected + STOP_DRAIN, stop_cycle_x,
                             owner_last_r, owner_last_b));
          end else if (cycles != expected)
            fail($sformatf("%0s: record AW first offered in %0d, expected %0d (stop %0d, last R beat %0d, last output B %0d, %0d of %0d output bursts before the stop)",
                           job.name, cycles, expected, stop_cycle_x, owner_last_r, owner_last_b,
                           owner_aw_before_stop, bursts.size()));
        end
        stop_known = 0;
      end
      if (axi_awvalid === 1'b1 && !stop_aw_waiting && axi_awaddr != job.slot) begin
        owner_aw_offers++;
        if (!stop_known || cycles < stop_cycle_x) owner_aw_before_stop = owner_aw_offers;
      end
      if (axi_rvalid === 1'b1 && axi_rready === 1'b1 && (axi_rid < RSY_DD_RD_TAGS || table_mine))
        owner_last_r = cycles;
      if (axi_bvalid === 1'b1 && axi_bready === 1'b1 && !record_b) owner_last_b = cycles;

      // events
      if (axi_rvalid === 1'b1 && axi_rready === 1'b1 && axi_rresp != RSY_DD_RESP_OKAY
          && (axi_rid < RSY_DD_RD_TAGS || table_own) && !job.record_offered) begin
        stop_at(STOP_READ, cycles, table_own);
        if (owner_read_error == 0) owner_read_error = cycles;
      end
      if (axi_bvalid === 1'b1 && axi_bready === 1'b1 && !record_b
          && axi_bresp != RSY_DD_RESP_OKAY && !job.record_offered) begin
        stop_at(STOP_WRITE, cycles);
        if (owner_write_error == 0) owner_write_error = cycles;
      end
      if (host_if.psel === 1'b1 && host_if.penable === 1'b1 && host_if.pready === 1'b1
          && host_if.pwrite === 1'b1 && host_if.paddr[15:2] == RSY_DD_REG_CTRL[15:2]
          && host_if.pwdata[RSY_DD_CTRL_ABORT] && !job.record_offered)
        stop_at(STOP_ABORT, cycles);
    end

    if (axi_awvalid === 1'b1 && axi_awready === 1'b1) stop_writes_open++;
    if (axi_bvalid === 1'b1 && axi_bready === 1'b1 && stop_writes_open > 0) stop_writes_open--;
    if (stop_writes_open >= RSY_DD_WR_OUTSTANDING && job != null) owner_out_held = cycles;
    stop_ar_waiting = axi_arvalid === 1'b1 && axi_arready !== 1'b1;
    stop_aw_waiting = axi_awvalid === 1'b1 && axi_awready !== 1'b1;
  end
end

final
  if (stop_counts[STOP_READ] + stop_counts[STOP_WRITE] + stop_counts[STOP_ABORT] > 0)
    $display("stop rule: %0d read error, %0d write error and %0d abort stops checked, %0d records (%0d against the drain bound)",
             stop_counts[STOP_READ], stop_counts[STOP_WRITE], stop_counts[STOP_ABORT],
             stop_records_checked, stop_records_bounded);

// address ranges that no read or write may touch
longint unsigned untouchable_low[$];
longint unsigned untouchable_high[$];

function automatic void check_untouched(string what, longint unsigned address,
                                        int unsigned beats);
  longint unsigned last = address + beats * RSY_DD_BEAT_BYTES;
  foreach (untouchable_low[i])
  if (address < untouchable_high[i] && untouchable_low[i] < last)
    fail($sformatf("%0s 0x%0h of %0d beats touches the untouchable 0x%0h..0x%0h", what, address,
                   beats, untouchable_low[i], untouchable_high[i] - 1));
endfunction

always @(posedge clk) begin
  if (!in_reset) begin
    if (axi_arvalid === 1'b1 && axi_arready === 1'b1 && axi_arid != RSY_DD_DESC_ID)
      check_untouched("read", axi_araddr, axi_arlen + 1);
    if (axi_awvalid === 1'b1 && axi_awready === 1'b1)
      check_untouched("write", axi_awaddr, axi_awlen + 1);
  end
end

// a completion record is offered only once every row read has returned
bit drain_watch = 0;

always @(posedge clk) begin
  if (!in_reset && drain_watch && axi_awvalid === 1'b1 && !stop_aw_waiting
      && monitor.order.size() > 0 && axi_awaddr == monitor.order[0].slot
      && u_hbm.spectrum_outstanding != 0)
    fail($sformatf("completion record offered with %0d row bursts outstanding",
                   u_hbm.spectrum_outstanding));
end

// the first cycle of an interrupt, and what the memory held open then. A descriptor discarded
// by an abort is read again later with its table, so its reads so far are forgotten there.
bit irq_watch = 0;
bit irq_seen = 0;
longint unsigned irq_cycle;
int unsigned irq_reads_open;
int unsigned irq_writes_open;
rsy_dd_tb_pkg::rsy_dd_job discarded[$];

always @(posedge clk) begin
  if (in_reset || !irq_watch) begin
    irq_seen = 0;
  end else if (!irq_seen && irq === 1'b1) begin
    irq_seen = 1;
    irq_cycle = cycles;
    irq_reads_open = u_hbm.reads.size();
    irq_writes_open = u_hbm.write_outstanding;
    foreach (discarded[i]) if (!discarded[i].record_offered) discarded[i].table_reads.delete();
  end
end

// a fresh host over a reset, with every random source back at its seed, so that a round
// repeats the one before it cycle for cycle up to the point where it departs
task automatic restart_block(int unsigned cycles_low, int unsigned round = 0);
  @(negedge clk);
  rst_n = 0;
  u_hbm.clear_injections();
  u_hbm.random = new(seed, 7);
  rnd = new(seed, 11);
  monitor = new();
  monitor.verbose = host.verbose;
  host = new(host_if, monitor, seed);
  host.verbose = monitor.verbose;
  host.next_address += longint'(round) * SPARE_SPAN;
  abort_writes.delete();
  status_clears.delete();
  quiet_from.delete();
  quiet_to.delete();
  quiet_what.delete();
  desc_offers.delete();
  irq_watch = 0;
  repeat (cycles_low) @(posedge clk);
  @(negedge clk);
  rst_n = 1;
  repeat (3) @(posedge clk);
endtask

task automatic wait_cycles_until(longint unsigned target);
  while (cycles < target) @(posedge clk);
endtask

// poll a STATUS bit until it reads the value
task automatic wait_status(int unsigned bit_index, bit value, string what,
                           int unsigned limit = 20000);
  bit [31:0] status;
  longint unsigned start = cycles;
  forever begin
    host.read_ok(RSY_DD_REG_STATUS, status);
    if (status[bit_index] == value) break;
    if (cycles - start > limit) begin
      fail($sformatf("%0s: STATUS 0x%02h, bit %0d not %0d after %0d cycles", what, status,
                     bit_index, value, limit));
      break;
    end
    host.idle(16);
  end
endtask

task automatic expect_irq_bits(bit [3:0] bits, string what);
  bit [31:0] value;
  host.read_ok(RSY_DD_REG_IRQ_STATUS, value);
  if ((value[3:0] & bits) != bits)
    fail($sformatf("%0s: IRQ_STATUS 0x%0h lacks 0x%0h", what, value, bits));
  host.write_ok(RSY_DD_REG_IRQ_STATUS, value);
endtask

// jobs the engine was told about and will never complete leave the host's books
function automatic void forget_pending();
  host.pending.delete();
  monitor.order.delete();
endfunction

// the restart of a halted ring: ENABLE off, idle, ring registers rewritten, ENABLE on
task automatic restart_ring(int unsigned size_log2);
  bit [31:0] status;
  host.enable(0);
  wait_status(RSY_DD_STS_IDLE, 1, "restart");
  forget_pending();
  host.setup_ring(size_log2);
  host.read_ok(RSY_DD_REG_STATUS, status);
  if (status[RSY_DD_STS_HALT_DESC] || status[RSY_DD_STS_HALT_COMPLETION])
    fail($sformatf("ring registers rewritten, STATUS 0x%02h still halted", status));
  host.read_expect(RSY_DD_REG_DESC_HEAD, 0, "DESC_HEAD after the ring registers");
  host.read_expect(RSY_DD_REG_DESC_TAIL, 0, "DESC_TAIL after the ring registers");
  host.enable(1);
endtask

// a copy of a job, posted again under a new name
function automatic rsy_dd_job repost_copy(rsy_dd_job job, string name);
  rsy_dd_job copy = new(name, job.desc);
  copy.model = job.model;
  copy.allowed_status = 8'(1) << job.model.status;
  return copy;
endfunction

function automatic longint unsigned input_bytes(rsy_dd_desc_t desc);
  return (64'd1 << desc.c) * desc.in_pitch;
endfunction

function automatic longint unsigned output_bytes(rsy_dd_desc_t desc);
  return (64'd1 << desc.c) * desc.out_pitch;
endfunction

// invalid descriptors

// a descriptor that breaks one numbered rule, and a valid one on that rule's edge
function automatic void rule_case(int unsigned rule, int unsigned variant, bit narrow,
                                  output rsy_dd_desc_t broken, output rsy_dd_desc_t boundary,
                                  output bit alone);
  int unsigned tout = 2 * BEAT_SAMPLES;
  int unsigned bytes = narrow ? 1 : 2;
  rsy_dd_desc_t base = shape(C_MIN, 1, 2, tout, narrow, 1);
  broken = base;
  boundary = base;
  alone = 1;
  case (rule)
    1: begin
      if (variant == 2) begin
        broken = shape(C_MIN, 0, 2, tout, narrow, 1);
        broken.use_table = 1;
        boundary = broken;
      end
    end
    2:
    if (variant == 0) broken.in_pitch += 32;
    else broken.out_pitch += 16;
    3: begin
      if (variant == 0) begin
        broken = shape(LOG2R - 1, 0, 1, tout, narrow, 1);
        boundary = shape(C_MIN, 0, 1, tout, narrow, 1);
      end else begin
        broken.c = C_MAX + 1;
        boundary = shape(C_MIN + 1, 1, 2, tout, narrow, 1);
      end
    end
    4: begin
      if (variant == 0) begin
        broken.k = 0;
        boundary = shape(C_MIN, 1, 1, tout, narrow, 1);
      end else begin
        broken = shape(C_MIN + 2, 1, LOG2R + 1, tout, narrow, 1);
        boundary = shape(C_MIN + 2, 1, LOG2R, tout, narrow, 1);
      end
    end
    5: begin
      broken = shape(C_MIN, C_MIN - 1, 2, tout, narrow, 1);
      boundary = shape(C_MIN, C_MIN - 2, 2, tout, narrow, 1);
    end
    6: begin
      broken.shift = (variant == 0) ? 16 : 31;
      boundary.shift = 15;
    end
    7: begin
      broken.use_table = 1;
      boundary = shape(C_MIN, 0, 2, tout, narrow, 1);
      boundary.use_table = 1;
    end
    8: begin
      broken.tout = (variant == 0) ? 0 : BEAT_SAMPLES / 2;
      boundary = shape(C_MIN, 1, 2, BEAT_SAMPLES, narrow, 1);
    end
    9: begin
      if (variant == 0) begin
        // L of 0 also breaks rule 10
        broken.len = 0;
        alone = 0;
      end else begin
        broken.len = (1 << RSY_DD_LEN_LOG2_MAX) + 1;
        broken.in_pitch = (longint'(broken.len) * bytes + 63) / 64 * 64;
      end
      boundary.len = 1 << RSY_DD_LEN_LOG2_MAX;
      boundary.in_pitch = (longint'(boundary.len) * bytes + 63) / 64 * 64;
    end
    10: broken.len -= 1;
    11: broken.in_pitch -= 64;
    12: broken.out_pitch = (variant == 0) ? 2 * tout - 64 : 0;
    default: ;
  endcase
endfunction

function automatic int unsigned rule_variants(int unsigned rule);
  case (rule)
    1: return 3;
    2, 3, 4, 6, 8, 9, 12: return 2;
    default: return 1;
  endcase
endfunction

// every rule broken alone, between two valid jobs, the later one on the rule's edge
task automatic test_invalid_rules();
  rsy_dd_job jobs[$];
  rsy_dd_job broken_jobs[$];
  longint unsigned spare;
  int unsigned count = 0;
  busy_memory();
  start_engine(4);
  spare = host.allocate(SPARE_SPAN);
  untouchable_low.push_back(spare);
  untouchable_high.push_back(spare + SPARE_SPAN);
  jobs.push_back(random_job("first valid", shape(C_MIN, 1, 2, 2 * BEAT_SAMPLES, 0, 1)));
  for (int unsigned rule = 1; rule <= RSY_DD_REF_RULES; rule++)
  for (int unsigned variant = 0; variant < rule_variants(rule); variant++) begin
    rsy_dd_desc_t broken;
    rsy_dd_desc_t boundary;
    bit alone;
    bit narrow = count % 2;
    bit [RSY_DD_REF_RULES:1] failing;
    rsy_dd_job job;
    int unsigned rows[][];
    int unsigned entries[];

    rule_case(rule, variant, narrow, broken, boundary, alone);
    broken.in_base = spare + 64'h1000_0000 + ((rule == 1 && variant == 0) ? 32 : 0);
    broken.out_base = spare + 64'h8000_0000 + ((rule == 1 && variant == 1) ? 16 : 0);
    broken.table_base = spare + 64'hc000_0000 + ((rule == 1 && variant == 2) ? 8 : 0);
    broken.tag = rnd.next();
    failing = rsy_dd_failing_rules(broken);
    job = new($sformatf("rule %0d variant %0d", rule, variant), broken);
    require(job.model.rule == rule, $sformatf("%0s fails rule %0d first", job.name,
                                              job.model.rule));
    if (alone)
      require(failing == (1 << (rule - 1)), $sformatf("%0s fails rules 0x%0h", job.name,
                                                      failing));
    jobs.push_back(job);
    broken_jobs.push_back(job);

    // the edge job reads only its fetch windows, so its rows hold just those samples
    boundary.tag = rnd.next();
    random_rows(1 << boundary.c, (boundary.len > 4096) ? pass_length(boundary.s, boundary.k, boundary.tout)
                : boundary.len, 0, narrow ? 255 : 65535, rows);
    entries = new[1 << boundary.c];
    foreach (entries[r]) entries[r] = 0;
    job = place($sformatf("edge of rule %0d variant %0d", rule, variant), boundary, rows, entries);
    require(job.model.rule == 0, $sformatf("%0s breaks rule %0d", job.name, job.model.rule));
    jobs.push_back(job);
    count++;
  end
  post_all(jobs);
  finish_jobs();
  foreach (broken_jobs[j])
  require(broken_jobs[j].checked && broken_jobs[j].status == RSY_DD_ST_INVALID,
          $sformatf("%0s did not complete as INVALID", broken_jobs[j].name));
  expect_irq_bits((1 << RSY_DD_IRQ_DONE) | (1 << RSY_DD_IRQ_JOB_ERROR), "invalid descriptors");
  $display("%0s: %0d broken descriptors completed INVALID", test_name, count);
endtask

// RANGE

// a table job over two super-groups whose entries leave room samples to spare, with one row of
// super-group 1 at the term i given an entry that passes the row end by one sample, or that
// just fits
function automatic rsy_dd_job range_job(string name, int unsigned k, int unsigned term,
                                        bit past, bit narrow);
  int unsigned room = 24;
  rsy_dd_desc_t desc = shape(LOG2R + 1, 0, k, 2 * BEAT_SAMPLES, narrow, k);
  int unsigned rows[][];
  int unsigned entries[];
  int unsigned row;
  rsy_dd_job job;
  desc.len += room;
  desc.in_pitch = (longint'(desc.len) * (narrow ? 1 : 2) + 63) / 64 * 64;
  desc.use_table = 1;
  entries = new[1 << desc.c];
  foreach (entries[r]) entries[r] = rnd.range(0, room);
  row = ROWS + ((1 << k) * rnd.range(0, (ROWS >> k) - 1)) + term;
  entries[row] = past ? room + 1 : room;
  random_rows(1 << desc.c, desc.len, 0, narrow ? 255 : 65535, rows);
  job = place(name, desc, rows, entries);
  return job;
endfunction

// output rows of super-groups that did not run still hold what was there before
function automatic void check_unwritten(rsy_dd_job job, bit [31:0] pattern);
  for (int unsigned row = job.model.groups_run() * ROWS; row < job.model.channels(); row++) begin
    longint unsigned address = job.model.output_row_address(row);
    for (longint unsigned offset = 0; offset < 2 * job.desc.tout; offset += 4)
    if (host.memory.read32(address + offset) != pattern) begin
      fail($sformatf("%0s: output row %0d of a super-group that stopped was written", job.name,
                     row));
      break;
    end
  end
endfunction

task automatic test_range_edges();
  rsy_dd_job jobs[$];
  rsy_dd_job stopped[$];
  rsy_dd_desc_t plain = shape(C_MIN, 0, 1, BEAT_SAMPLES, 0, 0);
  int unsigned ks[$];
  bit [31:0] pattern = 32'h5a5a_a5a5;
  busy_memory();
  start_engine(4);
  ks.push_back(LOG2R);
  ks.push_back(2);
  foreach (ks[n]) begin
    int unsigned k = ks[n];
    int unsigned last = (1 << k) - 1;
    jobs.push_back(random_job($sformatf("k %0d before", k), plain));
    jobs.push_back(range_job($sformatf("k %0d one past at i = 0", k), k, 0, 1, n % 2));
    jobs.push_back(random_job($sformatf("k %0d after i = 0", k), plain));
    jobs.push_back(range_job($sformatf("k %0d one past at i = %0d", k, last), k, last, 1,
                             !(n % 2)));
    jobs.push_back(random_job($sformatf("k %0d after i = %0d", k, last), plain));
    jobs.push_back(range_job($sformatf("k %0d fits at i = 0", k), k, 0, 0, n % 2));
    jobs.push_back(range_job($sformatf("k %0d fits at i = %0d", k, last), k, last, 0, n % 2));
  end
  foreach (jobs[j]) begin
    if (jobs[j].desc.use_table) host.fill(jobs[j].desc.out_base, output_bytes(jobs[j].desc),
                                          pattern);
    if (jobs[j].model.status == RSY_DD_ST_RANGE) begin
      require(jobs[j].model.range_group == 1, $sformatf("%0s: model finds RANGE in super-group %0d",
                                                        jobs[j].name, jobs[j].model.range_group));
      stopped.push_back(jobs[j]);
    end else if (jobs[j].desc.use_table) begin
      require(jobs[j].model.status == RSY_DD_ST_OK, $sformatf("%0s: model gives status %0d",
                                                              jobs[j].name, jobs[j].model.status));
    end
  end
  require(stopped.size() == 2 * ks.size(), "a past-the-row case is not RANGE in the model");
  post_all(jobs);
  finish_jobs();
  foreach (stopped[j]) begin
    require(stopped[j].status == RSY_DD_ST_RANGE, $sformatf("%0s completed with status %0d",
                                                            stopped[j].name, stopped[j].status));
    check_unwritten(stopped[j], pattern);
  end
endtask

// read and write errors

// a table job over many channels, so that its table takes two bursts
function automatic rsy_dd_job table_job(string name, int unsigned c, int unsigned tout);
  int unsigned room = 16;
  rsy_dd_desc_t desc = shape(c, 0, LOG2R, tout, 0, LOG2R);
  int unsigned rows[][];
  int unsigned entries[];
  desc.len += room;
  desc.in_pitch = (longint'(desc.len) * 2 + 63) / 64 * 64;
  desc.use_table = 1;
  entries = new[1 << c];
  foreach (entries[r]) entries[r] = rnd.range(0, room);
  random_rows(1 << c, desc.len, 0, 65535, rows);
  return place(name, desc, rows, entries);
endfunction

task automatic test_read_errors();
  rsy_dd_job jobs[$];
  rsy_dd_job failed[$];
  int unsigned c = (C_MAX < 9) ? C_MAX : 9;
  string names[4] = '{"row SLVERR", "row DECERR on one beat", "later table burst SLVERR",
                      "first table burst DECERR"};
  slow_memory();
  start_engine(4);
  drain_watch = 1;
  jobs.push_back(random_job("lead", shape(LOG2R + 1, 0, LOG2R, 4 * BEAT_SAMPLES, 0, 2)));
  for (int unsigned n = 0; n < 4; n++) begin
    rsy_dd_job job = table_job(names[n], c, BEAT_SAMPLES);
    longint unsigned rows_end = job.desc.in_base + input_bytes(job.desc);
    longint unsigned table_end = job.desc.table_base + job.table_bytes();
    require((2 << c) > RSY_DD_BLOCK_BYTES, "the table fits one burst");
    job.allowed_status = 1 << RSY_DD_ST_READ_ERROR;
    case (n)
      0: u_hbm.inject_read_error(rnd.range(40, 120), SLVERR, -1, 0, RSY_DD_RD_TAGS - 1,
                                 job.desc.in_base, rows_end);
      1: u_hbm.inject_read_error(rnd.range(40, 120), DECERR, 0, 0, RSY_DD_RD_TAGS - 1,
                                 job.desc.in_base, rows_end);
      2: u_hbm.inject_read_error(2, SLVERR, -1, RSY_DD_TABLE_ID, RSY_DD_TABLE_ID,
                                 job.desc.table_base, table_end);
      default: u_hbm.inject_read_error(1, DECERR, -1, RSY_DD_TABLE_ID, RSY_DD_TABLE_ID,
                                       job.desc.table_base, table_end);
    endcase
    jobs.push_back(job);
    failed.push_back(job);
    // the next job's rows differ from the failed job's, so a late beat in its rings shows
    jobs.push_back(table_job($sformatf("after %0s", names[n]), LOG2R + 2, 2 * BEAT_SAMPLES));
  end
  post_all(jobs);
  finish_jobs();
  drain_watch = 0;
  require(u_hbm.injected_errors == 4, $sformatf("%0d of 4 read errors were injected",
                                                u_hbm.injected_errors));
  foreach (failed[j])
  require(failed[j].status == RSY_DD_ST_READ_ERROR, $sformatf("%0s completed with status %0d",
                                                              failed[j].name, failed[j].status));
  expect_irq_bits((1 << RSY_DD_IRQ_DONE) | (1 << RSY_DD_IRQ_JOB_ERROR), "read errors");
endtask

task automatic test_write_errors();
  rsy_dd_job jobs[$];
  rsy_dd_job failed[$];
  busy_memory();
  start_engine(4);
  drain_watch = 1;
  for (int unsigned n = 0; n < 2; n++) begin
    rsy_dd_job job = random_job($sformatf("output %0s", n ? "DECERR" : "SLVERR"),
                                shape(LOG2R + 2, 0, LOG2R, 8 * BEAT_SAMPLES, n, 2));
    job.allowed_status = 1 << RSY_DD_ST_WRITE_ERROR;
    u_hbm.inject_write_error(rnd.range(3, 20), n ? DECERR : SLVERR, job.desc.out_base,
                             job.desc.out_base + output_bytes(job.desc));
    jobs.push_back(random_job($sformatf("before %0d", n), shape(LOG2R + 1, 1, 2, BEAT_SAMPLES,
                                                                1, 1)));
    jobs.push_back(job);
    failed.push_back(job);
    jobs.push_back(random_job($sformatf("after %0d", n), shape(LOG2R + 2, 0, LOG2R,
                                                               8 * BEAT_SAMPLES, !n, 2)));
  end
  post_all(jobs);
  finish_jobs();
  drain_watch = 0;
  require(u_hbm.injected_errors == 2, $sformatf("%0d of 2 write errors were injected",
                                                u_hbm.injected_errors));
  foreach (failed[j])
  require(failed[j].status == RSY_DD_ST_WRITE_ERROR, $sformatf("%0s completed with status %0d",
                                                               failed[j].name, failed[j].status));
  expect_irq_bits((1 << RSY_DD_IRQ_DONE) | (1 << RSY_DD_IRQ_JOB_ERROR), "write errors");
endtask

// halts of the ring

// an error on the descriptor read of the job after a running one
task automatic descriptor_halt(bit [1:0] resp);
  rsy_dd_job running = random_job("running at the halt", shape(LOG2R + 2, 0, LOG2R,
                                                                4 * BEAT_SAMPLES, 0, 2));
  rsy_dd_job refused = random_job("descriptor read fails", shape(LOG2R + 1, 1, 2,
                                                                 2 * BEAT_SAMPLES, 1, 1));
  rsy_dd_job again;
  bit [31:0] status;
  bit [15:0] first_index = host.tail;
  longint unsigned slot = host.desc_base + 64 * ((first_index + 1) % (1 << host.desc_size_log2));
  u_hbm.inject_read_error(1, resp, -1, RSY_DD_DESC_ID, RSY_DD_DESC_ID, slot, slot + 64);
  host.post_descriptor(running, 0);
  host.post_descriptor(refused, 0);
  host.ring_doorbell();
  host.wait_completion(running);
  require(running.status == RSY_DD_ST_OK, "the running job did not complete");
  wait_status(RSY_DD_STS_HALT_DESC, 1, "descriptor read error");
  host.idle(200);
  host.read_expect(RSY_DD_REG_DESC_HEAD, 32'(first_index + 1), "DESC_HEAD after the halt");
  host.read_ok(RSY_DD_REG_STATUS, status);
  require(!status[RSY_DD_STS_HALT_COMPLETION], "HALT_COMPLETION set by a descriptor error");
  require(refused.row_bursts == 0 && !refused.record_offered,
          "the refused descriptor ran");
  expect_irq_bits(1 << RSY_DD_IRQ_HALT, "descriptor read error");
  restart_ring(3);
  again = repost_copy(refused, "descriptor read again");
  host.post_descriptor(again);
  host.wait_completion(again);
endtask

// an error B on a running job's completion record, with the next job held behind it
task automatic completion_halt(bit [1:0] resp);
  rsy_dd_job failing = random_job("record B fails", shape(LOG2R + 1, 0, LOG2R,
                                                           2 * BEAT_SAMPLES, 0, 1));
  rsy_dd_job held = random_job("held behind the halt", shape(LOG2R + 1, 1, 2, 2 * BEAT_SAMPLES,
                                                             1, 1));
  rsy_dd_job again;
  bit [31:0] value;
  bit [15:0] head_before = host.head;
  longint unsigned start;
  host.post_descriptor(failing, 0);
  host.post_descriptor(held, 0);
  u_hbm.inject_write_error(1, resp, failing.slot, failing.slot + 64);
  host.ring_doorbell();

  // the record never lands, so the host does not read it back
  start = cycles;
  forever begin
    host.read_ok(RSY_DD_REG_DESC_HEAD, value);
    if (value[15:0] != head_before) break;
    if (cycles - start > 40000) begin
      fail("DESC_HEAD did not advance after the completion B error");
      break;
    end
    host.idle(32);
  end
  require(value[15:0] == head_before + 1, $sformatf("DESC_HEAD %0d after one completion",
                                                    value[15:0]));
  require(failing.record_done && failing.record_resp == resp,
          "the completion B did not carry the injected response");
  host.check_memory(failing);
  void'(host.pending.pop_front());
  host.head++;
  host.jobs++;
  host.out_samples += failing.out_beats * DD_S;
  host.sat_samples += failing.model.saturated();
  wait_status(RSY_DD_STS_HALT_COMPLETION, 1, "completion B error");
  host.idle(400);
  host.read_ok(RSY_DD_REG_STATUS, value);
  require(!value[RSY_DD_STS_HALT_DESC], "HALT_DESC set by a completion error");
  require(held.row_bursts == 0 && !held.record_offered, "a job started on a halted ring");
  expect_irq_bits(1 << RSY_DD_IRQ_HALT, "completion B error");
  host.read_expect(RSY_DD_REG_JOBS, 32'(host.jobs), "JOBS after the failed completion");
  restart_ring(3);
  again = repost_copy(held, "held job again");
  host.post_descriptor(again);
  host.wait_completion(again);
endtask

task automatic test_ring_halts();
  busy_memory();
  start_engine(3);
  descriptor_halt(SLVERR);
  descriptor_halt(DECERR);
  completion_halt(SLVERR);
  completion_halt(DECERR);
  finish_jobs();
  require(u_hbm.injected_errors == 4, $sformatf("%0d of 4 errors were injected",
                                                u_hbm.injected_errors));
endtask

// abort

typedef struct {
  longint unsigned start;
  longint unsigned record;
  longint unsigned end_cycle;
} abort_timeline_t;

// a long table job whose table crosses a 512-byte block, so a table burst is read mid-job,
// and a short table job posted once the first has output writes open
task automatic abort_jobs(output rsy_dd_job first, output rsy_dd_job second);
  int unsigned c = LOG2R + 3;
  rsy_dd_desc_t desc = shape(c, 0, LOG2R, 4 * BEAT_SAMPLES, 0, LOG2R);
  int unsigned rows[][];
  int unsigned entries[];
  int unsigned room = 12;
  desc.len += room;
  desc.in_pitch = (longint'(desc.len) * 2 + 63) / 64 * 64;
  desc.use_table = 1;
  desc.table_base = host.allocate(4096, 4096, RSY_DD_BLOCK_BYTES - (1 << c));
  entries = new[1 << c];
  foreach (entries[r]) entries[r] = rnd.range(0, room);
  random_rows(1 << c, desc.len, 0, 65535, rows);
  first = place("aborted", desc, rows, entries);
  second = table_job("held at the abort", LOG2R + 1, 2 * BEAT_SAMPLES);
  first.allowed_status = (1 << RSY_DD_ST_OK) | (1 << RSY_DD_ST_ABORTED);
  second.allowed_status = (1 << RSY_DD_ST_OK) | (1 << RSY_DD_ST_ABORTED);
endtask

// expected status of a job after an abort whose CTRL write had PREADY in P, once ABORT_DONE is
// set. A job that started by P + 1 and offered its record after P + 2 is ABORTED.
function automatic bit [7:0] status_after_abort(rsy_dd_job job, longint unsigned p);
  if (job.record_done && start_of(job) <= p + 1 && job.record_offer > p + 2)
    return 8'(1) << RSY_DD_ST_ABORTED;
  return 8'(1) << job.model.status;
endfunction

// one round from reset: both jobs posted, then an abort at offset cycles after ENABLE, or when
// row, table and output traffic are all open (offset -2), or none (offset -1)
task automatic abort_round(int unsigned round, longint signed offset, bit enable_at_once,
                           output abort_timeline_t timeline, output int p_offset,
                           output int record_margin, output bit [2:0] open_kinds);
  rsy_dd_job first;
  rsy_dd_job second;
  rsy_dd_job jobs[$];
  longint unsigned base;
  longint unsigned p;
  longint unsigned issue;
  longint unsigned desc_seen;
  bit [31:0] value;
  int unsigned table_open;

  restart_block(4, round);
  slow_memory();
  host.setup_ring(3);
  host.write_ok(RSY_DD_REG_IRQ_ENABLE, 1 << RSY_DD_IRQ_ABORT_DONE);
  abort_jobs(first, second);
  jobs.push_back(first);
  jobs.push_back(second);
  host.post_descriptor(first);
  host.enable(1);
  base = cycles;

  // the second job's doorbell once the first has output writes open, so that its early table
  // read meets row reads and output writes
  fork
    begin
      while (u_hbm.write_outstanding == 0 && !irq_watch) @(posedge clk);
      host.post_descriptor(second);
    end
  join_none
  p_offset = 0;
  record_margin = 0;
  open_kinds = 0;

  if (offset == -1) begin
    first.allowed_status = 1 << RSY_DD_ST_OK;
    second.allowed_status = 1 << RSY_DD_ST_OK;
    host.wait_all();
    host.final_checks();
    timeline.start = start_of(first) - base;
    timeline.record = first.record_offer - base;
    timeline.end_cycle = first.record_b - base;
    return;
  end

  if (offset == -2) begin
    forever begin
      table_open = 0;
      foreach (u_hbm.reads[i]) if (u_hbm.reads[i].id == RSY_DD_TABLE_ID) table_open++;
      if (u_hbm.spectrum_outstanding > 0 && table_open > 0 && u_hbm.write_outstanding > 0) break;
      if (first.record_offered) break;
      @(posedge clk);
    end
  end else begin
    wait_cycles_until(base + offset);
  end
  issue = cycles;
  table_open = 0;
  foreach (u_hbm.reads[i]) if (u_hbm.reads[i].id == RSY_DD_TABLE_ID) table_open++;
  open_kinds = {u_hbm.write_outstanding > 0, table_open > 0, u_hbm.spectrum_outstanding > 0};
  irq_watch = 1;
  host.write_ok(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ABORT);
  #1;
  if (enable_at_once) host.enable(1);
  require(abort_writes.size() == 1, "the abort write was not seen");
  p = abort_writes[0];
  p_offset = p - issue;
  discarded.delete();
  foreach (jobs[j]) discarded.push_back(jobs[j]);

  // ABORT_DONE once nothing is open
  while (!irq_seen && cycles - p < 40000) @(posedge clk);
  require(irq_seen, "no ABORT_DONE interrupt");
  require(irq_reads_open == 0 && irq_writes_open == 0, $sformatf(
          "ABORT_DONE with %0d reads and %0d writes open in the memory", irq_reads_open,
          irq_writes_open));
  foreach (desc_offers[i])
  require(desc_offers[i] <= p + 2 || desc_offers[i] > irq_cycle, $sformatf(
          "descriptor read offered %0d cycles after the abort, before ABORT_DONE",
          desc_offers[i] - p));
  no_start_between(p + 1, irq_cycle, "job started after the abort, before ABORT_DONE");
  irq_watch = 0;
  host.read_ok(RSY_DD_REG_STATUS, value);
  require(value[RSY_DD_STS_ABORT_DONE], $sformatf("STATUS 0x%02h after the abort", value));
  host.read_ok(RSY_DD_REG_CTRL, value);
  require(value[RSY_DD_CTRL_ENABLE] == enable_at_once && !value[RSY_DD_CTRL_ABORT], $sformatf(
          "CTRL reads 0x%0h after the abort", value));
  expect_irq_bits(1 << RSY_DD_IRQ_ABORT_DONE, "abort");
  desc_seen = monitor.descriptor_reads;

  first.allowed_status = status_after_abort(first, p);
  second.allowed_status = status_after_abort(second, p);
  if (first.record_offered) record_margin = int'(first.record_offer) - int'(p);
  if (!enable_at_once) begin
    host.enable(1);
    host.read_ok(RSY_DD_REG_STATUS, value);
    require(!value[RSY_DD_STS_ABORT_DONE], "ENABLE left STATUS.ABORT_DONE set");
  end
  host.wait_all();
  host.final_checks();
  check_quiet_windows();
  require(monitor.descriptor_reads > desc_seen || second.record_done,
          "the ring did not fetch again after the abort");
  progress($sformatf("round %0d: abort P at %0d, first job status %0d, record offer %0d after P",
                     round, p - base, first.status, record_margin));
endtask

task automatic test_abort_sweep();
  abort_timeline_t timeline;
  abort_timeline_t unused;
  int p_offset;
  int margin;
  bit [2:0] open_kinds;
  bit [2:0] kinds_seen = 0;
  int unsigned round = 0;
  bit kept = 0;
  bit aborted = 0;
  longint signed span;
  real points[6] = '{0.0, 0.1, 0.3, 0.5, 0.7, 0.9};

  abort_round(round++, -1, 0, timeline, p_offset, margin, open_kinds);
  span = timeline.record - timeline.start;
  require(span > 100, $sformatf("the aborted job takes %0d cycles", span));

  // through the job, one round with ENABLE written again at once
  foreach (points[n]) begin
    longint signed offset = longint'(timeline.start) + longint'(points[n] * span)
        - ((n == 0) ? 40 : 0);
    abort_round(round++, offset < 1 ? 1 : offset, n == 3, unused, p_offset, margin, open_kinds);
    kinds_seen |= open_kinds;
  end
  abort_round(round++, -2, 0, unused, p_offset, margin, open_kinds);
  require(open_kinds == 3'b111, $sformatf("no abort with rows, table and writes all open (%b)",
                                          open_kinds));
  kinds_seen |= open_kinds;

  // around the first offer of the completion AW, P from 6 before it to 1 after
  for (int delta = -6; delta <= 1; delta++) begin
    abort_round(round++, longint'(timeline.record) + delta - 2 - p_offset, 0, unused, p_offset,
                margin, open_kinds);
    if (margin == 2) kept = 1;
    if (margin == 3) aborted = 1;
  end
  require(kept && aborted, $sformatf(
          "the sweep missed the P+2 boundary (record at P+2 seen %0b, at P+3 seen %0b)", kept,
          aborted));
  require(kinds_seen == 3'b111, $sformatf("open traffic kinds seen at aborts %b", kinds_seen));
  $display("%0s: %0d rounds, aborted job spans %0d cycles", test_name, round, span);
endtask

// reset

// reset at a random point of the current traffic, then the first APB access in the first
// cycle after the synchronized release
task automatic reset_in_traffic(int unsigned hold);
  bit [31:0] value;
  bit slverr;
  int unsigned delay = rnd.range(1, 2 * CLOCK_HALF - 1);
  @(posedge clk);
  #(delay);
  rst_n = 0;
  repeat (hold) begin
    @(posedge clk);
    #1;
    if (axi_arvalid !== 1'b0 || axi_awvalid !== 1'b0 || axi_wvalid !== 1'b0
        || axi_rready !== 1'b0 || axi_bready !== 1'b0 || irq !== 1'b0
        || host_if.pready !== 1'b0)
      fail("a port is not quiet in reset");
  end
  @(negedge clk);
  rst_n = 1;
  monitor = new();
  monitor.verbose = host.verbose;
  host = new(host_if, monitor, seed + hold);
  host.verbose = monitor.verbose;
  @(posedge clk);
  @(posedge clk);
  host.apb_read(RSY_DD_REG_ID, value, slverr);
  require(!slverr && value == (RSY_DD_ID_BASE | RSY_DD_BUILD_ID), $sformatf(
          "first APB read after reset: 0x%08h, PSLVERR %0b", value, slverr));
  host.read_expect(RSY_DD_REG_CTRL, 0, "CTRL after reset");
  host.read_expect(RSY_DD_REG_STATUS, 1 << RSY_DD_STS_IDLE, "STATUS after reset");
  host.read_expect(RSY_DD_REG_DESC_HEAD, 0, "DESC_HEAD after reset");
  host.read_expect(RSY_DD_REG_JOBS, 0, "JOBS after reset");
  host.read_expect(RSY_DD_REG_IRQ_STATUS, 0, "IRQ_STATUS after reset");
  host.read_expect(RSY_DD_REG_OUT_SAMPLES_LO, 0, "OUT_SAMPLES after reset");
endtask

task automatic test_reset_traffic();
  int unsigned both_open = 0;
  for (int unsigned round = 0; round < 3; round++) begin
    rsy_dd_job jobs[$];
    busy_memory();
    start_engine(3, round == 1);
    for (int n = 0; n < 8; n++) jobs.push_back(mixed_job($sformatf("round %0d job %0d", round, n)));
    post_all(jobs);
    // a random point of the traffic, moved on to the next cycle with reads and writes open
    repeat (rnd.range(50, 600)) @(posedge clk);
    for (int unsigned waited = 0; waited < 2000; waited++) begin
      if (u_hbm.reads.size() > 0 && u_hbm.write_outstanding > 0) break;
      @(posedge clk);
    end
    // the network can be between a job's last read and its first write
    for (int unsigned waited = 0; waited < 20000; waited++) begin
      if (u_hbm.reads.size() + u_hbm.write_outstanding > 0) break;
      @(posedge clk);
    end
    require(u_hbm.reads.size() + u_hbm.write_outstanding > 0, "nothing open at the reset");
    if (u_hbm.reads.size() > 0 && u_hbm.write_outstanding > 0) both_open++;
    reset_in_traffic(rnd.range(2, 12));
  end
  busy_memory();
  start_engine(3);
  begin
    rsy_dd_job jobs[$];
    for (int n = 0; n < 3; n++) jobs.push_back(mixed_job($sformatf("after the resets %0d", n)));
    post_all(jobs);
  end
  finish_jobs();
  require(both_open > 0, "no reset met reads and writes open together");
endtask

// a run from random flop and memory contents, seen at the address and data outputs before the
// reset reaches them
bit random_start_seen = 0;

function automatic bit random_ports_seen();
  return !$isunknown(axi_araddr) && axi_araddr != 0 || !$isunknown(axi_awaddr) && axi_awaddr != 0
      || !$isunknown(axi_wdata) && axi_wdata != 0
      || !$isunknown(host_if.prdata) && host_if.prdata != 0;
endfunction

initial begin
  string name;
  if ($value$plusargs("TEST=%s", name) && name == "random_start") begin
    #1;
    random_start_seen = random_ports_seen();
  end
end

task automatic test_random_start();
  rsy_dd_job jobs[$];
  require($test$plusargs("RANDOM_INIT"), "random_start runs only from a random start state");
  require(random_start_seen, "no register of the engine held a random start value");
  host.read_expect(RSY_DD_REG_ID, RSY_DD_ID_BASE | RSY_DD_BUILD_ID, "ID");
  host.read_expect(RSY_DD_REG_STATUS, 1 << RSY_DD_STS_IDLE, "STATUS");
  host.read_expect(RSY_DD_REG_IRQ_STATUS, 0, "IRQ_STATUS");
  host.read_expect(RSY_DD_REG_DESC_SIZE, RSY_DD_DESC_SIZE_RESET, "DESC_SIZE");
  busy_memory();
  start_engine(3, 1);
  for (int n = 0; n < 4; n++) jobs.push_back(mixed_job($sformatf("job %0d", n)));
  post_all(jobs);
  finish_jobs();
endtask

// error responses on reads that an abort dropped

function automatic bit read_open(bit [6:0] id);
  foreach (u_hbm.reads[i]) if (u_hbm.reads[i].id == id) return 1;
  return 0;
endfunction

task automatic test_abort_dropped_reads();
  rsy_dd_job first;
  rsy_dd_job lead;
  rsy_dd_job held;
  bit [31:0] value;
  bit open;
  slow_memory();
  host.setup_ring(3);

  // descriptor read open at the abort
  first = random_job("descriptor read open at the abort", shape(LOG2R + 1, 0, LOG2R,
                                                                 2 * BEAT_SAMPLES, 0, 1));
  host.post_descriptor(first);
  u_hbm.inject_read_error(1, SLVERR, -1, RSY_DD_DESC_ID, RSY_DD_DESC_ID, first.slot,
                          first.slot + 64);
  host.enable(1);
  while (monitor.descriptor_reads == 0) @(posedge clk);
  host.write_ok(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ABORT);
  open = read_open(RSY_DD_DESC_ID);
  require(open, "the descriptor read returned before the abort");
  wait_status(RSY_DD_STS_ABORT_DONE, 1, "abort with a descriptor read open");
  require(u_hbm.injected_errors == 1, "the descriptor read error was not injected");
  host.read_ok(RSY_DD_REG_STATUS, value);
  require(!value[RSY_DD_STS_HALT_DESC], $sformatf(
          "STATUS 0x%02h: a dropped descriptor read halted the ring", value));
  host.read_ok(RSY_DD_REG_IRQ_STATUS, value);
  require(value[3:0] == 1 << RSY_DD_IRQ_ABORT_DONE, $sformatf("IRQ_STATUS 0x%0h after the abort",
                                                              value));
  host.write_ok(RSY_DD_REG_IRQ_STATUS, value);
  host.enable(1);
  host.wait_completion(first);

  // held job's table burst open at the abort
  lead = random_job("lead at the abort", shape(LOG2R + 2, 0, LOG2R, 16 * BEAT_SAMPLES, 0, 2));
  held = table_job("held with its table read open", LOG2R + 1, 2 * BEAT_SAMPLES);
  lead.allowed_status = (1 << RSY_DD_ST_OK) | (1 << RSY_DD_ST_ABORTED);
  u_hbm.inject_read_error(1, DECERR, -1, RSY_DD_TABLE_ID, RSY_DD_TABLE_ID, held.desc.table_base,
                          held.desc.table_base + held.table_bytes());
  host.post_descriptor(lead, 0);
  host.post_descriptor(held, 0);
  host.ring_doorbell();
  while (!held.table_read_seen && !lead.record_offered) @(posedge clk);
  require(held.table_read_seen, "the held job's table was not read while the lead ran");
  host.write_ok(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ABORT);
  open = read_open(RSY_DD_TABLE_ID);
  require(open, "the held job's table burst returned before the abort");
  wait_status(RSY_DD_STS_ABORT_DONE, 1, "abort with a table read open");
  require(u_hbm.injected_errors == 2, "the table read error was not injected");
  host.read_ok(RSY_DD_REG_STATUS, value);
  require(!value[RSY_DD_STS_HALT_DESC] && !value[RSY_DD_STS_HALT_COMPLETION], $sformatf(
          "STATUS 0x%02h after the abort", value));

  // fetched and read again
  held.table_reads.delete();
  host.enable(1);
  finish_jobs();
  require(held.status == RSY_DD_ST_OK, "the held job failed after its table read was dropped");
  $display("%0s: lead completed with status %0d, held job %0d", test_name, lead.status,
           held.status);
endtask

// Status priority, from the stop events seen at the port for the oldest job: an error beat of its
// row or table bursts, an error B of its output bursts, and RANGE, which the model gives. A job
// whose row reads ended before its error beat came back was stopped by RANGE first.
localparam int unsigned EVENT_READ = 0;
localparam int unsigned EVENT_RANGE = 1;
localparam int unsigned EVENT_WRITE = 2;

bit priority_watch = 0;
bit priority_offer_waiting = 0;
int unsigned event_mixes[8];

always @(posedge clk) begin
  if (in_reset) begin
    priority_offer_waiting = 0;
  end else begin
    if (priority_watch && axi_awvalid === 1'b1 && !priority_offer_waiting
        && monitor.order.size() > 0 && axi_awaddr == monitor.order[0].slot
        && monitor.order[0].model.rule == 0 && stop_owner == monitor.order[0]) begin
      automatic rsy_dd_job job = monitor.order[0];
      automatic bit [2:0] events = 0;
      automatic int unsigned status;
      events[EVENT_READ] = owner_read_error != 0;
      events[EVENT_WRITE] = owner_write_error != 0;
      events[EVENT_RANGE] = job.model.status == RSY_DD_ST_RANGE
          && (owner_read_error == 0 || owner_last_row_ar < owner_read_error);
      status = events[EVENT_READ] ? RSY_DD_ST_READ_ERROR : events[EVENT_RANGE] ? RSY_DD_ST_RANGE
          : events[EVENT_WRITE] ? RSY_DD_ST_WRITE_ERROR : RSY_DD_ST_OK;
      job.allowed_status = 8'(1) << status;
      event_mixes[events]++;
      if (host.verbose > 0)
        $display("[%0d] %0s: stop events %b (error beat %0d, error B %0d, last row AR %0d), status %0d expected",
                 cycles, job.name, events, owner_read_error, owner_write_error,
                 owner_last_row_ar, status);
    end
    priority_offer_waiting = axi_awvalid === 1'b1 && axi_awready !== 1'b1;
  end
end

// a table job of 2^extra super-groups with RANGE in range_group, none if negative
function automatic rsy_dd_job stop_job(string name, int unsigned extra, int unsigned tout,
                                       int range_group);
  int unsigned room = 8;
  rsy_dd_desc_t desc = shape(LOG2R + extra, 0, LOG2R, tout, 0, 1);
  int unsigned rows[][];
  int unsigned entries[];
  desc.len += room;
  desc.in_pitch = (longint'(desc.len) * 2 + 63) / 64 * 64;
  desc.use_table = 1;
  entries = new[1 << desc.c];
  foreach (entries[r]) entries[r] = rnd.range(0, room);
  if (range_group >= 0) entries[range_group*ROWS+rnd.range(0, ROWS-1)] = room + 1;
  random_rows(1 << desc.c, desc.len, 0, 65535, rows);
  return place(name, desc, rows, entries);
endfunction

// the rows of super-group q
function automatic longint unsigned group_rows(rsy_dd_job job, int unsigned q);
  return job.desc.in_base + longint'(q) * ROWS * job.desc.in_pitch;
endfunction

// an error beat of the job at the port, or for RANGE, which the port does not show, the limit
task automatic wait_event(int unsigned event_bit, rsy_dd_job job, int unsigned limit = 5000);
  longint unsigned start = cycles;
  while (!(event_bit == EVENT_READ && stop_owner == job && owner_read_error != 0)
         && !job.record_offered && cycles - start < limit)
    @(posedge clk);
endtask

task automatic wait_output(rsy_dd_job job, int unsigned count, int unsigned limit = 5000);
  longint unsigned start = cycles;
  while (job.out_bursts.size() < count && !job.record_offered && cycles - start < limit)
    @(posedge clk);
endtask

task automatic wait_injected(rsy_dd_job job, longint unsigned count, int unsigned limit = 5000);
  longint unsigned start = cycles;
  while (u_hbm.injected_errors == count && !job.record_offered && cycles - start < limit)
    @(posedge clk);
endtask

// pairs of stop events in one job, ordered by holding back R or W beats. The walker checks
// RANGE well ahead of the output path, so a job stopped by RANGE has had no output burst to
// fail in the cases tried, and RANGE with a write error is not made here.
task automatic test_status_priority();
  rsy_dd_job jobs[$];
  busy_memory();
  u_hbm.set_ready(100, 100, 100);
  start_engine(4);
  priority_watch = 1;
  for (int unsigned round = 0; round < 2; round++) begin
    rsy_dd_job job;
    longint unsigned injected;

    // RANGE, then a read error on a burst whose R beats were held
    job = stop_job($sformatf("RANGE, then read error %0d", round), 3, 2 * BEAT_SAMPLES, 2 + round);
    injected = u_hbm.injected_errors;
    u_hbm.inject_read_error(1, DECERR, -1, 0, RSY_DD_RD_TAGS - 1, group_rows(job, 1),
                            group_rows(job, 2));
    host.post_descriptor(job);
    wait_injected(job, injected);
    u_hbm.stall_reads(600);
    wait_event(EVENT_RANGE, job, 600);
    host.wait_completion(job);

    // a write error on a burst whose W beats are held, then a read error on held R beats
    job = stop_job($sformatf("write error, then read error %0d", round), 4, 16 * BEAT_SAMPLES,
                   -1);
    injected = u_hbm.injected_errors;
    u_hbm.inject_write_error(1 + round, DECERR, job.desc.out_base,
                             job.desc.out_base + output_bytes(job.desc));
    host.post_descriptor(job);
    wait_output(job, 1 + round);
    u_hbm.set_ready(100, 100, 0);
    wait_injected(job, injected);
    injected = u_hbm.injected_errors;
    u_hbm.inject_read_error(1, SLVERR, -1, 0, RSY_DD_RD_TAGS - 1, job.desc.in_base,
                            job.desc.in_base + input_bytes(job.desc));
    wait_injected(job, injected);
    u_hbm.stall_reads(200);
    wait_event(EVENT_READ, job);
    u_hbm.set_ready(100, 100, 100);
    host.wait_completion(job);
    u_hbm.clear_injections();
  end
  jobs.push_back(random_job("after", shape(LOG2R + 1, 0, LOG2R, 2 * BEAT_SAMPLES, 0, 1)));
  post_all(jobs);
  finish_jobs();
  priority_watch = 0;
  $display("%0s: jobs by stop events: %0d none, %0d read, %0d RANGE, %0d write", test_name,
           event_mixes[0], event_mixes[1], event_mixes[2], event_mixes[4]);
  $display("%0s: %0d read and RANGE, %0d read and write, %0d RANGE and write, %0d all three",
           test_name, event_mixes[3], event_mixes[5], event_mixes[6], event_mixes[7]);
  require(event_mixes[3] == 2 && event_mixes[5] == 2, "a pair of stop events did not meet");
endtask

// RANGE and a write error in one job

// The output bursts of the job at the head of the order by AW and B cycle, its last row AR and
// its first error B. RANGE is not seen at the port, and the last row AR stands in for it, because
// a job stopped by RANGE reads no further. The stop itself is checked by the flow checker.
bit pair_watch = 0;
longint unsigned pair_aw[$];
longint unsigned pair_b[$];
bit pair_records[$];
longint unsigned pair_range = 0;
longint unsigned pair_error_b = 0;

always @(posedge clk) begin
  if (in_reset) begin
    pair_records.delete();
  end else if (pair_watch && monitor.order.size() > 0) begin
    automatic bit record = axi_awaddr == monitor.order[0].slot;
    if (axi_awvalid === 1'b1 && axi_awready === 1'b1) begin
      pair_records.push_back(record);
      if (!record) pair_aw.push_back(cycles);
    end
    if (axi_bvalid === 1'b1 && axi_bready === 1'b1 && pair_records.size() > 0)
      if (!pair_records.pop_front()) begin
        pair_b.push_back(cycles);
        if (axi_bresp != RSY_DD_RESP_OKAY && pair_error_b == 0) pair_error_b = cycles;
      end
    if (axi_arvalid === 1'b1 && axi_arid < RSY_DD_RD_TAGS) pair_range = cycles;
  end
end

function automatic void pair_clear();
  pair_aw.delete();
  pair_b.delete();
  pair_range = 0;
  pair_error_b = 0;
endfunction

// output of a stopped job: every burst answered OKAY holds the model's samples, and every other
// expected burst still holds the fill
function automatic int unsigned check_stopped_output(rsy_dd_job job, bit [15:0] fill);
  bit [1:0] resp_of[bit [47:0]];
  rsy_dd_burst_t bursts[$];
  int unsigned wrong = 0;
  int unsigned stored_bursts = 0;
  foreach (job.out_bursts[i])
  resp_of[burst_key(job.out_bursts[i].address, job.out_bursts[i].beats)] =
      (i < job.out_resps.size()) ? job.out_resps[i] : DECERR;
  for (int unsigned q = 0; q < job.model.groups(); q++) job.model.write_bursts(q, bursts);
  foreach (bursts[b]) begin
    bit [47:0] key = burst_key(bursts[b].address, bursts[b].beats);
    bit stored = resp_of.exists(key) && resp_of[key] == RSY_DD_RESP_OKAY;
    longint unsigned last = bursts[b].address + bursts[b].beats * RSY_DD_BEAT_BYTES;
    if (stored) stored_bursts++;
    for (longint unsigned address = bursts[b].address; address < last; address += 2) begin
      int expected = stored ? job.model.expected_at(address) : int'(fill);
      bit [15:0] seen = host.memory.read16(address);
      if (expected < 0 || seen != expected[15:0]) begin
        if (wrong++ < 4)
          fail($sformatf("%0s: output 0x%0h holds 0x%04h, expected %0s (burst %0s)", job.name,
                         address, seen, expected < 0 ? "no write" : $sformatf("0x%04h",
                         expected), stored ? "answered OKAY" : "not stored"));
      end
    end
  end
  if (wrong > 4) fail($sformatf("%0s: %0d output samples wrong in all", job.name, wrong));
  return stored_bursts;
endfunction

task automatic expect_irq_exact(bit [3:0] bits, string what);
  bit [31:0] value;
  host.read_ok(RSY_DD_REG_IRQ_STATUS, value);
  if (value != 32'(bits)) fail($sformatf("%0s: IRQ_STATUS 0x%0h, expected 0x%0h", what, value,
                                         bits));
  host.write_ok(RSY_DD_REG_IRQ_STATUS, value);
endtask

// STATUS without halt or ABORT_DONE, and the counters against the records so far
task automatic expect_quiet_status(string what);
  bit [31:0] value;
  host.read_ok(RSY_DD_REG_STATUS, value);
  if (value[RSY_DD_STS_ABORT_DONE] || value[RSY_DD_STS_HALT_DESC]
      || value[RSY_DD_STS_HALT_COMPLETION])
    fail($sformatf("%0s: STATUS 0x%02h", what, value));
  host.final_checks();
endtask

// a table job of 512 channels with RANGE in its last super-group, whose table starts 64 bytes
// before a block's end. The walker checks a super-group only a few ahead of the generators, so
// output bursts of earlier super-groups are open when it reaches RANGE, and a write error early
// in the job comes well before it. The shift averages the terms, so outputs rarely saturate.
function automatic rsy_dd_job pair_job(string name);
  int unsigned room = 8;
  rsy_dd_desc_t desc = shape(9, 0, LOG2R, 4 * BEAT_SAMPLES, 0, LOG2R);
  int unsigned rows[][];
  int unsigned entries[];
  int unsigned last_group = (1 << (desc.c - LOG2R)) - 1;
  desc.len += room;
  desc.in_pitch = (longint'(desc.len) * 2 + 63) / 64 * 64;
  desc.use_table = 1;
  desc.table_base = host.allocate(4096, 4096, RSY_DD_BLOCK_BYTES - 64);
  entries = new[1 << desc.c];
  foreach (entries[r]) entries[r] = rnd.range(0, room);
  entries[last_group*ROWS+rnd.range(0, ROWS-1)] = room + 1;
  random_rows(1 << desc.c, desc.len, 0, 65535, rows);
  return place(name, desc, rows, entries);
endfunction

// one run from reset of a RANGE job alone, with the index-th output burst answered with an
// error (none if negative), then a plain job
task automatic range_first_round(int index, output rsy_dd_job job, output rsy_dd_job after);
  bit [15:0] fill = 16'h5a5a;
  restart_block(4);
  busy_memory();
  start_engine(3);
  job = pair_job("RANGE, then write error");
  after = random_job("after RANGE and write error", shape(LOG2R + 1, 1, LOG2R - 1,
                                                          4 * BEAT_SAMPLES, 0, 1));
  host.fill(job.desc.out_base, output_bytes(job.desc), {fill, fill});
  job.allowed_status = 1 << RSY_DD_ST_RANGE;
  if (index >= 0)
    u_hbm.inject_write_error(index + 1, SLVERR, job.desc.out_base,
                             job.desc.out_base + output_bytes(job.desc));
  pair_clear();
  pair_watch = 1;
  host.post_descriptor(job);
  host.wait_completion(job);
  pair_watch = 0;
  if (index >= 0) begin
    int unsigned stored;
    require(u_hbm.injected_errors == 1, "the write error was not injected");
    require(pair_range != 0 && pair_error_b > pair_range, $sformatf(
            "the last row AR at %0d and the error B at %0d are not in that order", pair_range,
            pair_error_b));
    require(job.status == RSY_DD_ST_RANGE, $sformatf("%0s completed with status %0d", job.name,
                                                     job.status));
    stored = check_stopped_output(job, fill);
    require(stored > 0, "no output burst of the RANGE job was stored");
    expect_irq_exact((1 << RSY_DD_IRQ_DONE) | (1 << RSY_DD_IRQ_JOB_ERROR), job.name);
    expect_quiet_status(job.name);
    $display("%0s: last row AR at %0d, error B at %0d on output burst %0d of %0d, %0d stored",
             test_name, pair_range, pair_error_b, index, job.out_bursts.size(), stored);
  end
  host.post_descriptor(after);
  host.wait_completion(after);
endtask

task automatic test_range_write_error();
  rsy_dd_job job;
  rsy_dd_job after;
  bit [15:0] fill = 16'h5a5a;
  int index = -1;
  int unsigned stored;

  // a run without the error finds the last output burst accepted before the job's last row AR and
  // answered after it. The run is repeated from reset with that burst's B an error, which
  // changes nothing before the B.
  range_first_round(-1, job, after);
  require(pair_range != 0, "the RANGE job read no row");
  require(pair_aw.size() == pair_b.size(), $sformatf("%0d output AWs and %0d Bs", pair_aw.size(),
                                                      pair_b.size()));
  foreach (pair_aw[i]) if (pair_aw[i] < pair_range && pair_b[i] > pair_range) index = i;
  require(index >= 0, $sformatf("no output burst was open at the last row AR (%0d bursts, AR at %0d)",
                                pair_aw.size(), pair_range));
  if (index < 0) return;
  range_first_round(index, job, after);

  // a write error early in the first super-group, RANGE in the last one
  job = pair_job("write error, then RANGE");
  host.fill(job.desc.out_base, output_bytes(job.desc), {fill, fill});
  job.allowed_status = 1 << RSY_DD_ST_WRITE_ERROR;
  u_hbm.inject_write_error(2, DECERR, job.desc.out_base, job.desc.out_base + output_bytes(job.desc
                           ));
  pair_clear();
  pair_watch = 1;
  host.post_descriptor(job);
  host.wait_completion(job);
  pair_watch = 0;
  require(u_hbm.injected_errors == 2, "the second write error was not injected");
  require(pair_error_b != 0, "no error B on the job's output");
  require(job.status == RSY_DD_ST_WRITE_ERROR, $sformatf("%0s completed with status %0d",
                                                         job.name, job.status));
  require(job.row_bursts > 0 && job.model.range_group == job.model.groups() - 1,
          "the job did not run as planned");
  stored = check_stopped_output(job, fill);
  expect_irq_exact((1 << RSY_DD_IRQ_DONE) | (1 << RSY_DD_IRQ_JOB_ERROR), job.name);
  expect_quiet_status(job.name);
  $display("%0s: error B at %0d, last row AR at %0d, %0d of %0d output bursts stored", test_name,
           pair_error_b, pair_range, stored, job.out_bursts.size());
  after = random_job("after write error and RANGE", shape(LOG2R + 2, 0, LOG2R, 8 * BEAT_SAMPLES,
                                                          1, 0));
  host.post_descriptor(after);
  finish_jobs();
  require(host.write_errors == 1, $sformatf("%0d jobs completed WRITE_ERROR, expected 1",
                                            host.write_errors));
  require(host.status_count[RSY_DD_ST_RANGE] == 1, "the RANGE job was not counted once");
endtask

// a second ABORT write

function automatic int count_after(ref longint unsigned events[$], input longint unsigned from,
                                   longint unsigned last_cycle = '1);
  int count = 0;
  foreach (events[i]) if (events[i] > from && events[i] <= last_cycle) count++;
  return count;
endfunction

function automatic longint unsigned first_after(ref longint unsigned events[$],
                                                input longint unsigned from);
  foreach (events[i]) if (events[i] > from) return events[i];
  return 0;
endfunction

// write ABORT and return P, the cycle of its PREADY
task automatic abort_now(output longint unsigned p);
  int unsigned seen = abort_writes.size();
  host.write_ok(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ABORT);
  #1;
  require(abort_writes.size() == seen + 1, "the abort write was not seen");
  p = abort_writes[abort_writes.size()-1];
endtask

// The interrupt of ABORT_DONE, with nothing open in the memory and no fetch or start before it.
// STATUS is polled meanwhile, and when ABORT_DONE was clear before the abort no read may show it
// set before the interrupt.
task automatic wait_abort_done(longint unsigned p, string what, bit was_clear = 1);
  int unsigned polls = 0;
  while (!irq_seen && cycles - p < 40000) begin
    bit [31:0] status;
    host.read_ok(RSY_DD_REG_STATUS, status);
    #1;
    polls++;
    if (was_clear && status[RSY_DD_STS_ABORT_DONE] && !irq_seen)
      fail($sformatf("%0s: STATUS 0x%02h shows ABORT_DONE before its interrupt", what, status));
  end
  require(irq_seen, $sformatf("%0s: no ABORT_DONE interrupt", what));
  require(irq_reads_open == 0 && irq_writes_open == 0, $sformatf(
          "%0s: ABORT_DONE with %0d reads and %0d writes open in the memory", what,
          irq_reads_open, irq_writes_open));
  require(count_after(desc_offers, p + 2, irq_cycle) == 0, $sformatf(
          "%0s: descriptor read first offered after P + 2 and before ABORT_DONE", what));
  no_start_between(p + 1, irq_cycle, $sformatf("%0s: job started before ABORT_DONE", what));
  progress($sformatf("%0s: STATUS polled %0d times before the interrupt", what, polls));
endtask

// the status of a job running at an abort with P: its own when its record AW was offered by
// P + 2, ABORTED otherwise
task automatic settle_aborted(rsy_dd_job job, longint unsigned p);
  while (!job.record_offered) @(posedge clk);
  job.allowed_status = (job.record_offer <= p + 2) ? 8'(1) << job.model.status
      : 8'(1) << RSY_DD_ST_ABORTED;
  host.wait_completion(job);
endtask

task automatic wait_traffic(rsy_dd_job job);
  while (!(u_hbm.spectrum_outstanding > 0 && u_hbm.write_outstanding > 0) && !job.record_offered)
    @(posedge clk);
  require(!job.record_offered, $sformatf("%0s completed before its traffic was caught",
                                         job.name));
endtask

task automatic test_abort_twice();
  rsy_dd_job first;
  rsy_dd_job held;
  rsy_dd_job extra;
  longint unsigned p;
  longint unsigned p_enable;
  longint unsigned p_again;
  bit [31:0] value;
  bit [3:0] error_bit;
  int unsigned reads_open;
  int unsigned writes_open;

  slow_memory();
  host.setup_ring(3);
  host.write_ok(RSY_DD_REG_IRQ_ENABLE, 1 << RSY_DD_IRQ_ABORT_DONE);

  // an abort while a job runs and the next is held
  first = random_job("aborted first", shape(LOG2R + 2, 0, LOG2R, 16 * BEAT_SAMPLES, 0, 2));
  held = random_job("held at both aborts", shape(LOG2R + 1, 1, 2, 4 * BEAT_SAMPLES, 1, 1));
  host.post_descriptor(first, 0);
  host.post_descriptor(held, 0);
  host.ring_doorbell();
  host.enable(1);
  wait_traffic(first);
  irq_watch = 1;
  abort_now(p);
  wait_abort_done(p, "first abort");
  settle_aborted(first, p);
  require(held.row_bursts == 0 && !held.record_offered, "the held job ran after the abort");
  host.read_ok(RSY_DD_REG_STATUS, value);
  require(value[RSY_DD_STS_ABORT_DONE] && !value[RSY_DD_STS_BUSY], $sformatf(
          "STATUS 0x%02h after the first abort", value));
  error_bit = (first.status != RSY_DD_ST_OK) << RSY_DD_IRQ_JOB_ERROR;
  expect_irq_exact((1 << RSY_DD_IRQ_DONE) | error_bit | (1 << RSY_DD_IRQ_ABORT_DONE),
                   "first abort");
  irq_watch = 0;
  @(posedge clk);
  require(irq === 1'b0, "irq high with IRQ_STATUS clear");

  // ABORT again with nothing open: ABORT_DONE is set again and raises its interrupt. The level's
  // fall between is checked by the flow checker.
  irq_watch = 1;
  abort_now(p_again);
  wait_abort_done(p_again, "second abort with nothing open", 0);
  $display("%0s: first abort P %0d, job status %0d; second abort P %0d, ABORT_DONE interrupt at %0d",
           test_name, p, first.status, p_again, irq_cycle);
  host.read_ok(RSY_DD_REG_STATUS, value);
  require(value[RSY_DD_STS_ABORT_DONE] && value[RSY_DD_STS_IDLE] && !value[RSY_DD_STS_BUSY],
          $sformatf("STATUS 0x%02h after the second abort", value));
  expect_irq_exact(1 << RSY_DD_IRQ_ABORT_DONE, "second abort with nothing open");
  irq_watch = 0;
  host.read_expect(RSY_DD_REG_CTRL, 0, "CTRL after the second abort");
  require(count_after(desc_offers, p_again) == 0, "a descriptor was read with ENABLE clear");
  no_start_between(p_again, cycles, "job started with ENABLE clear");

  // ENABLE clears ABORT_DONE, and the held job is fetched again and runs exactly
  host.enable(1);
  host.read_ok(RSY_DD_REG_STATUS, value);
  require(!value[RSY_DD_STS_ABORT_DONE], $sformatf("STATUS 0x%02h after ENABLE", value));
  host.wait_completion(held);
  require(held.status == RSY_DD_ST_OK, "the held job did not complete OK");
  expect_irq_exact(1 << RSY_DD_IRQ_DONE, "held job");

  // ABORT, ENABLE and ABORT again, all while reads and writes of the aborted job are open.
  // Nothing is fetched or started until ABORT_DONE, which comes once everything is answered.
  first = random_job("aborted twice", shape(LOG2R + 2, 0, LOG2R, 16 * BEAT_SAMPLES, 1, 1));
  held = random_job("held at the double abort", shape(LOG2R + 1, 0, LOG2R, 4 * BEAT_SAMPLES, 0,
                                                      2));
  extra = random_job("posted after the double abort", shape(LOG2R + 2, 1, 2, 2 * BEAT_SAMPLES, 0,
                                                            1));
  host.post_descriptor(first, 0);
  host.post_descriptor(held, 0);
  host.ring_doorbell();
  wait_traffic(first);
  irq_watch = 1;
  abort_now(p);
  host.enable(1);
  p_enable = cycles;
  abort_now(p_again);
  reads_open = u_hbm.reads.size();
  writes_open = u_hbm.write_outstanding;
  require(!irq_seen && reads_open + writes_open > 0, $sformatf(
          "the second ABORT came with %0d reads and %0d writes open, ABORT_DONE %0b", reads_open,
          writes_open, irq_seen));
  wait_abort_done(p, "ABORT, ENABLE, ABORT");
  require(irq_cycle > p_again, "ABORT_DONE before the second ABORT write");
  settle_aborted(first, p);
  host.read_ok(RSY_DD_REG_STATUS, value);
  require(value[RSY_DD_STS_ABORT_DONE] && value[RSY_DD_STS_IDLE], $sformatf(
          "STATUS 0x%02h after the double abort", value));
  host.read_expect(RSY_DD_REG_CTRL, 0, "CTRL after the double abort");
  error_bit = (first.status != RSY_DD_ST_OK) << RSY_DD_IRQ_JOB_ERROR;
  expect_irq_exact((1 << RSY_DD_IRQ_DONE) | error_bit | (1 << RSY_DD_IRQ_ABORT_DONE),
                   "double abort");
  irq_watch = 0;
  require(held.row_bursts == 0 && !held.record_offered, "the held job ran during the aborts");

  host.enable(1);
  host.read_ok(RSY_DD_REG_STATUS, value);
  require(!value[RSY_DD_STS_ABORT_DONE], $sformatf("STATUS 0x%02h after ENABLE", value));
  host.post_descriptor(extra);
  finish_jobs();
  require(held.status == RSY_DD_ST_OK && extra.status == RSY_DD_ST_OK,
          "a job after the double abort did not complete OK");
  check_quiet_windows();
  $display("%0s: double abort P %0d and %0d, ENABLE at %0d, ABORT_DONE at %0d, %0d reads and %0d writes open at the second, job status %0d",
           test_name, p, p_again, p_enable, irq_cycle, reads_open, writes_open, first.status);
endtask

`include "rsy_dd_long_tests.svh"

task automatic run_error_tests(input string name, output bit handled);
  handled = 1;
  case (name)
    "invalid_rules": test_invalid_rules();
    "range_edges": test_range_edges();
    "read_errors": test_read_errors();
    "write_errors": test_write_errors();
    "ring_halts": test_ring_halts();
    "abort_sweep": test_abort_sweep();
    "reset_traffic": test_reset_traffic();
    "random_start": test_random_start();
    "abort_dropped_reads": test_abort_dropped_reads();
    "status_priority": test_status_priority();
    "range_write_error": test_range_write_error();
    "abort_twice": test_abort_twice();
    "largest_job": test_largest_job();
    "random_faults": test_random_faults();
    default: handled = 0;
  endcase
endtask

`include "rsy_dd_random_tests.svh"

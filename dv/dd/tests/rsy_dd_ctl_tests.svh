// descriptor fetch, abort, job start and BUSY tests, included at the end of rsy_dd_reg_tests.svh

localparam int unsigned DESC_BEATS = RSY_DD_DESC_BYTES / RSY_DD_BEAT_BYTES;

// port events, by cycle
longint unsigned ctl_apb_cycle = 0;
longint unsigned ctl_desc_accepts[$];
longint unsigned ctl_desc_addresses[$];
longint unsigned ctl_desc_lasts[$];
longint unsigned ctl_table_lasts[$];

always @(posedge clk) begin
  if (!in_reset) begin
    if (host_if.psel === 1'b1 && host_if.penable === 1'b1 && host_if.pready === 1'b1)
      ctl_apb_cycle = cycles;
    if (axi_arvalid === 1'b1 && axi_arready === 1'b1 && axi_arid == RSY_DD_DESC_ID) begin
      ctl_desc_accepts.push_back(cycles);
      ctl_desc_addresses.push_back(axi_araddr);
    end
    if (axi_rvalid === 1'b1 && axi_rready === 1'b1 && axi_rlast === 1'b1) begin
      if (axi_rid == RSY_DD_DESC_ID) ctl_desc_lasts.push_back(cycles);
      if (axi_rid == RSY_DD_TABLE_ID) ctl_table_lasts.push_back(cycles);
    end
  end
end

// first offer of every table AR
longint unsigned ctl_table_offers[$];
longint unsigned ctl_table_offer_addresses[$];
longint unsigned ctl_table_accepts[$];
bit ctl_ar_waiting = 0;

always @(posedge clk) begin
  if (in_reset) begin
    ctl_ar_waiting = 0;
  end else begin
    if (axi_arvalid === 1'b1 && !ctl_ar_waiting && axi_arid == RSY_DD_TABLE_ID) begin
      ctl_table_offers.push_back(cycles);
      ctl_table_offer_addresses.push_back(axi_araddr);
    end
    if (axi_arvalid === 1'b1 && axi_arready === 1'b1 && axi_arid == RSY_DD_TABLE_ID)
      ctl_table_accepts.push_back(cycles);
    ctl_ar_waiting = axi_arvalid === 1'b1 && axi_arready !== 1'b1;
  end
end

// memory with one fixed read latency and no backpressure, so that a round repeats the one
// before it cycle for cycle
task automatic ctl_restart(int unsigned round, int unsigned latency);
  restart_block(4, round);
  ctl_desc_accepts.delete();
  ctl_desc_addresses.delete();
  ctl_desc_lasts.delete();
  ctl_table_lasts.delete();
  ctl_table_offers.delete();
  ctl_table_offer_addresses.delete();
  ctl_table_accepts.delete();
  u_hbm.set_latency(latency, latency);
  u_hbm.set_r_stalls(0);
  u_hbm.set_ready(100, 100, 100);
  u_hbm.set_b_latency(1);
  host.setup_ring(3);
  host.write_ok(RSY_DD_REG_IRQ_ENABLE, (1 << RSY_DD_IRQ_HALT) | (1 << RSY_DD_IRQ_ABORT_DONE));
endtask

// an APB write and the cycle of its PREADY
task automatic ctl_write(bit [15:0] address, bit [31:0] data, output longint unsigned p,
                         output bit slverr);
  host.apb_write(address, data, slverr);
  #1;
  p = ctl_apb_cycle;
endtask

// cycles from a clock edge to the PREADY of a write started there
task automatic ctl_lead(output longint unsigned lead);
  longint unsigned start;
  longint unsigned p;
  bit slverr;
  @(posedge clk);
  start = cycles;
  ctl_write(RSY_DD_REG_IRQ_STATUS, 0, p, slverr);
  lead = p - start;
endtask

// start an access so that its PREADY falls in the target cycle
task automatic ctl_wait_for(longint unsigned target, longint unsigned lead, string what);
  @(posedge clk);
  if (cycles + lead > target)
    fail($sformatf("%0s: PREADY for cycle %0d cannot be placed, %0d is too late", what, target,
                   cycles + lead));
  while (cycles + lead < target) @(posedge clk);
endtask

task automatic ctl_wait_queue(ref longint unsigned events[$], input int unsigned count,
                              string what, int unsigned limit = 5000);
  longint unsigned start = cycles;
  while (events.size() < count && cycles - start < limit) @(posedge clk);
  require(events.size() >= count, $sformatf("%0s did not happen within %0d cycles", what, limit));
endtask

function automatic int ctl_offers_after(longint unsigned last_allowed,
                                        longint unsigned last_cycle = '1);
  int count = 0;
  foreach (desc_offers[i])
  if (desc_offers[i] > last_allowed && desc_offers[i] <= last_cycle) count++;
  return count;
endfunction

function automatic rsy_dd_job ctl_job(string name);
  return random_job(name, shape(LOG2R + 1, 0, LOG2R, 2 * BEAT_SAMPLES, 0, 2));
endfunction

// record a job whose completion B carried an error, which is never read back
function automatic void ctl_book_unread(rsy_dd_job job);
  host.check_memory(job);
  void'(host.pending.pop_front());
  host.head++;
  host.jobs++;
  host.out_samples += job.out_beats * DD_S;
  host.sat_samples += job.model.saturated();
endfunction

// descriptor request withdrawn

localparam int unsigned WITHDRAW_ABORT = 0;
localparam int unsigned WITHDRAW_DISABLE = 1;
localparam int unsigned WITHDRAW_HALT = 2;

// The first job's first row AR is held at the port by ARREADY low, and the second descriptor is
// posted so that its read waits behind it. The CTRL write follows gap cycles after the doorbell.
task automatic withdraw_stalled(int unsigned variant, int unsigned gap, int unsigned round);
  rsy_dd_job first;
  rsy_dd_job second;
  longint unsigned tail_p;
  longint unsigned p;
  longint unsigned first_offers;
  bit slverr;
  bit [31:0] value;
  string what = $sformatf("%0s %0d cycles after the doorbell",
                          variant == WITHDRAW_ABORT ? "ABORT" : "ENABLE cleared", gap);

  ctl_restart(round, 30);
  first = ctl_job({what, ", first"});
  second = ctl_job({what, ", second"});
  host.post_descriptor(first);
  host.enable(1);
  ctl_wait_queue(ctl_desc_accepts, 1, {what, ": first descriptor read"});
  u_hbm.set_ready(0, 100, 100);
  while (!first.row_read_seen) @(posedge clk);
  host.idle(4);
  require(first.row_bursts == 0, {what, ": the row AR was accepted with ARREADY low"});

  host.post_descriptor(second, 0);
  host.rung_tail = host.tail;
  ctl_write(RSY_DD_REG_DESC_TAIL, 32'(host.tail), tail_p, slverr);
  repeat (gap) @(posedge clk);
  irq_watch = 1;
  ctl_write(RSY_DD_REG_CTRL, variant == WITHDRAW_ABORT ? 1 << RSY_DD_CTRL_ABORT : 0, p, slverr);
  first_offers = desc_offers.size();
  host.idle(20);
  u_hbm.set_ready(100, 100, 100);

  if (variant == WITHDRAW_ABORT) begin
    while (!irq_seen && cycles - p < 20000) @(posedge clk);
    require(irq_seen, {what, ": no ABORT_DONE interrupt"});
    settle_aborted(first, p);
    require(first.status == RSY_DD_ST_ABORTED, $sformatf("%0s: first job status %0d", what,
                                                          first.status));
    host.read_ok(RSY_DD_REG_STATUS, value);
    require(value == ((1 << RSY_DD_STS_IDLE) | (1 << RSY_DD_STS_ABORT_DONE)), $sformatf(
            "%0s: STATUS 0x%02h after the abort", what, value));
    expect_irq_exact((1 << RSY_DD_IRQ_DONE) | (1 << RSY_DD_IRQ_JOB_ERROR)
                     | (1 << RSY_DD_IRQ_ABORT_DONE), what);
  end else begin
    host.wait_completion(first);
    wait_status(RSY_DD_STS_IDLE, 1, what);
    host.read_expect(RSY_DD_REG_STATUS, 1 << RSY_DD_STS_IDLE, what);
    expect_irq_exact(1 << RSY_DD_IRQ_DONE, what);
  end
  irq_watch = 0;
  host.idle(200);
  require(ctl_offers_after(p + 2) == 0, $sformatf(
          "%0s: descriptor AR first offered %0d cycles after the CTRL write's PREADY", what,
          (desc_offers.size() > 0) ? desc_offers[desc_offers.size()-1] - p : 0));
  require(desc_offers.size() == first_offers && ctl_desc_accepts.size() == 1, $sformatf(
          "%0s: %0d descriptor reads, the second was not withdrawn", what,
          ctl_desc_accepts.size()));
  require(second.row_bursts == 0 && !second.record_offered, {what, ": the second job ran"});

  host.enable(1);
  host.wait_all();
  host.final_checks();
  require(ctl_desc_addresses.size() >= 2 && ctl_desc_addresses[1] == second.slot, $sformatf(
          "%0s: fetching resumed at 0x%0h, not at the second slot 0x%0h", what,
          ctl_desc_addresses.size() >= 2 ? ctl_desc_addresses[1] : 0, second.slot));
  require(first.status == (variant == WITHDRAW_ABORT ? RSY_DD_ST_ABORTED : RSY_DD_ST_OK)
          && second.status == RSY_DD_ST_OK, {what, ": job status"});
  progress($sformatf("%0s: doorbell PREADY %0d, CTRL PREADY %0d", what, tail_p, p));
endtask

// The first job's completion B halts the ring, and the second descriptor's doorbell lands at
// offset cycles from that B. A reference of 0 runs the first job alone to time the B.
task automatic withdraw_halt(int offset, int unsigned round, longint unsigned reference,
                             output longint unsigned b_cycle, output int landed);
  rsy_dd_job first;
  rsy_dd_job second;
  rsy_dd_job again;
  longint unsigned base;
  longint unsigned lead;
  longint unsigned tail_p;
  longint unsigned b;
  bit slverr;
  bit [31:0] value;
  string what = $sformatf("halt with the doorbell at B%0s%0d", offset < 0 ? "" : "+", offset);

  ctl_restart(round, 30);
  first = ctl_job({what, ", first"});
  second = ctl_job({what, ", second"});
  host.post_descriptor(first);
  u_hbm.inject_write_error(1, SLVERR, first.slot, first.slot + 64);
  ctl_lead(lead);
  host.enable(1);
  base = cycles;
  irq_watch = 1;
  landed = 0;
  if (reference != 0) begin
    host.post_descriptor(second, 0);
    host.rung_tail = host.tail;
    ctl_wait_for(longint'(base) + longint'(reference) + offset, lead, what);
    ctl_write(RSY_DD_REG_DESC_TAIL, 32'(host.tail), tail_p, slverr);
  end
  while (!first.record_done && cycles - base < 20000) @(posedge clk);
  require(first.record_done && first.record_resp == SLVERR, {what, ": no error B on the record"});
  b = first.record_b;
  b_cycle = b - base;
  if (reference == 0) return;
  landed = int'(tail_p) - int'(b);

  host.idle(300);
  require(ctl_offers_after(b + 2) == 0, $sformatf(
          "%0s: descriptor AR first offered %0d cycles after the halting B", what,
          desc_offers[desc_offers.size()-1] - b));
  require(irq_seen, {what, ": no HALT interrupt"});
  host.read_ok(RSY_DD_REG_STATUS, value);
  require(value[RSY_DD_STS_HALT_COMPLETION] && !value[RSY_DD_STS_HALT_DESC]
          && !value[RSY_DD_STS_ABORT_DONE], $sformatf("%0s: STATUS 0x%02h", what, value));
  require(ctl_desc_lasts.size() == ctl_desc_accepts.size(), $sformatf(
          "%0s: %0d descriptor reads accepted, %0d returned", what, ctl_desc_accepts.size(),
          ctl_desc_lasts.size()));
  require(second.row_bursts == 0 && !second.record_offered, {what, ": a job ran on a halted ring"});
  irq_watch = 0;
  ctl_book_unread(first);

  restart_ring(3);
  expect_irq_exact((1 << RSY_DD_IRQ_DONE) | (1 << RSY_DD_IRQ_HALT), what);
  again = repost_copy(second, {what, ", second again"});
  host.post_descriptor(again);
  host.wait_all();
  host.final_checks();
  require(again.status == RSY_DD_ST_OK, {what, ": the reposted job did not complete OK"});
  progress($sformatf("%0s: doorbell PREADY %0d, B %0d, %0d descriptor reads before the restart",
                     what, tail_p, b, ctl_desc_accepts.size()));
endtask

task automatic test_desc_withdraw();
  longint unsigned reference;
  int landed;
  int unsigned round = 0;
  bit seen[int];

  for (int unsigned gap = 0; gap < 6; gap++) begin
    withdraw_stalled(WITHDRAW_ABORT, gap, round++);
    withdraw_stalled(WITHDRAW_DISABLE, gap, round++);
  end

  withdraw_halt(0, round++, 0, reference, landed);
  for (int offset = -8; offset <= 4; offset++) begin
    longint unsigned unused;
    withdraw_halt(offset, round++, reference, unused, landed);
    seen[landed] = 1;
  end
  for (int offset = -3; offset <= 3; offset++)
  require(seen.exists(offset), $sformatf("no round put the doorbell's PREADY at B%0s%0d",
                                         offset < 0 ? "" : "+", offset));
  $display("%0s: %0d rounds, halt doorbells from B%0d to B+%0d", test_name, round,
           seen.first(landed) ? landed : 0, seen.last(landed) ? landed : 0);
endtask

// descriptor read error against an abort

// The descriptor read's last beat carries resp and comes offset cycles after the ABORT write's
// PREADY P. A reference of 0 runs without an abort or error, to time the read.
task automatic error_at_abort(bit [1:0] resp, int offset, int unsigned round,
                              longint unsigned reference, output longint unsigned last_beat,
                              output int landed);
  rsy_dd_job job;
  rsy_dd_job again;
  longint unsigned lead;
  longint unsigned a;
  longint unsigned p;
  longint unsigned d;
  bit slverr;
  bit halted;
  bit [31:0] value;
  string what = $sformatf("%0s on the last descriptor beat at P%0s%0d",
                          resp == SLVERR ? "SLVERR" : "DECERR", offset < 0 ? "" : "+", offset);

  ctl_restart(round, 60);
  job = ctl_job(what);
  host.post_descriptor(job, 0);
  ctl_lead(lead);
  if (reference != 0)
    u_hbm.inject_read_error(1, resp, DESC_BEATS - 1, RSY_DD_DESC_ID, RSY_DD_DESC_ID);
  host.ring_doorbell();
  host.enable(1);
  ctl_wait_queue(ctl_desc_accepts, 1, {what, ": descriptor read"});
  a = ctl_desc_accepts[0];
  if (reference == 0) begin
    ctl_wait_queue(ctl_desc_lasts, 1, {what, ": descriptor beat"});
    last_beat = ctl_desc_lasts[0] - a;
    landed = 0;
    host.wait_all();
    return;
  end

  irq_watch = 1;
  ctl_wait_for(longint'(a) + longint'(reference) - offset, lead, what);
  ctl_write(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ABORT, p, slverr);
  ctl_wait_queue(ctl_desc_lasts, 1, {what, ": descriptor beat"});
  d = ctl_desc_lasts[0];
  landed = int'(d) - int'(p);
  halted = d < p;
  while (!irq_seen && cycles - p < 5000) @(posedge clk);
  require(irq_seen, {what, ": no interrupt"});
  host.idle(100);
  irq_watch = 0;

  host.read_ok(RSY_DD_REG_STATUS, value);
  require(value == ((1 << RSY_DD_STS_IDLE) | (1 << RSY_DD_STS_ABORT_DONE)
                    | (halted << RSY_DD_STS_HALT_DESC)), $sformatf(
          "%0s: beat at P%0s%0d, STATUS 0x%02h, expected ABORT_DONE and IDLE%0s", what,
          landed < 0 ? "" : "+", landed, value, halted ? " and HALT_DESC" : ""));
  expect_irq_exact((halted << RSY_DD_IRQ_HALT) | (1 << RSY_DD_IRQ_ABORT_DONE), what);
  require(ctl_desc_accepts.size() == 1 && job.row_bursts == 0, {what, ": fetched or ran"});

  if (halted) begin
    restart_ring(3);
    again = repost_copy(job, {what, ", again"});
    host.post_descriptor(again);
  end else begin
    host.enable(1);
    again = job;
  end
  host.wait_all();
  host.final_checks();
  require(again.status == RSY_DD_ST_OK, {what, ": the job did not complete OK after the restart"});
  require(ctl_desc_addresses.size() == 2 && ctl_desc_addresses[1] == again.slot, $sformatf(
          "%0s: %0d descriptor reads, the restart did not fetch its slot", what,
          ctl_desc_addresses.size()));
  progress($sformatf("%0s: P %0d, last beat %0d, %0s", what, p, d, halted ? "halted" : "dropped"));
endtask

task automatic test_desc_error_abort();
  longint unsigned reference;
  longint unsigned unused;
  int landed;
  int unsigned round = 0;
  bit [1:0] responses[2] = '{SLVERR, DECERR};

  error_at_abort(SLVERR, 0, round++, 0, reference, landed);
  foreach (responses[r]) begin
    bit seen[int];
    for (int offset = -4; offset <= 2; offset++) begin
      error_at_abort(responses[r], offset, round++, reference, unused, landed);
      seen[landed] = 1;
    end
    for (int offset = -4; offset <= 2; offset++)
    require(seen.exists(offset), $sformatf("no round put the beat at P%0s%0d",
                                           offset < 0 ? "" : "+", offset));
  end
  $display("%0s: %0d rounds, descriptor beat %0d cycles after its AR", test_name, round,
           reference);
endtask

// BUSY of a held table descriptor

// ENABLE is cleared while the descriptor read is open. A STATUS read, or a DESC_SIZE write,
// then has its PREADY offset cycles after the descriptor's last beat. A reference of 0 runs
// without a probe to time the beats.
task automatic table_busy_probe(bit write, int offset, int unsigned round,
                                longint unsigned desc_reference, longint unsigned table_reference,
                                output longint unsigned desc_last,
                                output longint unsigned table_last, output int state);
  rsy_dd_job job;
  longint unsigned lead;
  longint unsigned a;
  longint unsigned p;
  longint unsigned d;
  longint unsigned t;
  bit slverr;
  bit busy;
  bit [31:0] value;
  string what = $sformatf("%0s at the descriptor beat%0s%0d", write ? "DESC_SIZE write" :
                          "STATUS read", offset < 0 ? "" : "+", offset);

  ctl_restart(round, 40);
  job = table_job(what, LOG2R + 1, 2 * BEAT_SAMPLES);
  host.post_descriptor(job, 0);
  ctl_lead(lead);
  host.ring_doorbell();
  host.enable(1);
  ctl_wait_queue(ctl_desc_accepts, 1, {what, ": descriptor read"});
  a = ctl_desc_accepts[0];
  host.enable(0);
  require(ctl_desc_lasts.size() == 0, {what, ": ENABLE cleared after the descriptor returned"});
  state = 0;

  if (desc_reference == 0) begin
    ctl_wait_queue(ctl_desc_lasts, 1, {what, ": descriptor beat"});
    ctl_wait_queue(ctl_table_lasts, 1, {what, ": first table burst with ENABLE clear"});
    desc_last = ctl_desc_lasts[0] - a;
    table_last = ctl_table_lasts[0] - a;
    return;
  end

  ctl_wait_for(longint'(a) + longint'(desc_reference) + offset, lead, what);
  if (write) ctl_write(RSY_DD_REG_DESC_SIZE, 3, p, slverr);
  else begin
    host.apb_read(RSY_DD_REG_STATUS, value, slverr);
    #1;
    p = ctl_apb_cycle;
  end
  ctl_wait_queue(ctl_table_lasts, 1, {what, ": first table burst"});
  d = ctl_desc_lasts[0];
  t = ctl_table_lasts[0];
  busy = write ? slverr : value[RSY_DD_STS_BUSY];
  state = busy ? 1 : 2;

  // A probe up to the table burst's last beat must see BUSY. The specification gives no time for
  // BUSY to fall after that beat, so IDLE is required only from 8 cycles after it, the bound it
  // gives for validation.
  if (p >= d && p <= t) begin
    if (write)
      require(slverr, $sformatf("%0s: ring write accepted %0d cycles before the table burst returned",
                                what, t - p));
    else require(value[RSY_DD_STS_BUSY] && !value[RSY_DD_STS_IDLE], $sformatf(
                 "%0s: STATUS 0x%02h %0d cycles before the table burst returned", what, value,
                 t - p));
  end
  if (p >= t + 8) begin
    if (write)
      require(!slverr, $sformatf("%0s: ring write refused %0d cycles after the table burst returned",
                                 what, p - t));
    else require(!value[RSY_DD_STS_BUSY] && value[RSY_DD_STS_IDLE], $sformatf(
                 "%0s: STATUS 0x%02h %0d cycles after the table burst returned", what, value,
                 p - t));
  end
  if (!write) require(!slverr && value[RSY_DD_STS_HALT_DESC +: 2] == 0
                      && !value[RSY_DD_STS_ABORT_DONE], $sformatf("%0s: STATUS 0x%02h", what,
                                                                   value));
  host.read_expect(RSY_DD_REG_DESC_TAIL, (write && !slverr) ? 0 : 1, {what, ", DESC_TAIL"});
  host.read_expect(RSY_DD_REG_DESC_SIZE, 3, {what, ", DESC_SIZE"});
  require(job.row_bursts == 0 && !job.record_offered,
          {what, ": the job started with ENABLE clear"});
  if (p >= t + 8 && !write) begin
    host.enable(1);
    host.wait_all();
    host.final_checks();
    require(job.status == RSY_DD_ST_OK, {what, ": the held job did not complete OK"});
  end
  desc_last = d - a;
  table_last = t - a;
  progress($sformatf("%0s: beat %0d, table beat %0d, PREADY %0d, %0s", what, d, t, p,
                     busy ? "busy" : "idle"));
endtask

task automatic test_table_busy();
  longint unsigned desc_reference;
  longint unsigned table_reference;
  longint unsigned d;
  longint unsigned t;
  int state;
  int unsigned round = 0;
  int last_busy[2] = '{-100, -100};
  int first_idle[2] = '{1000, 1000};

  table_busy_probe(0, 0, round++, 0, 0, desc_reference, table_reference, state);
  require(table_reference > desc_reference, "the table burst came before the descriptor");
  for (int offset = 0; offset <= int'(table_reference - desc_reference) + 12; offset++)
  for (int write = 0; write < 2; write++) begin
    table_busy_probe(write, offset, round++, desc_reference, table_reference, d, t, state);
    if (state == 1 && offset > last_busy[write]) last_busy[write] = offset;
    if (state == 2 && offset < first_idle[write]) first_idle[write] = offset;
  end
  $display("%0s: %0d rounds, table burst returned %0d cycles after the descriptor, last busy probe at %0d (read) and %0d (write), first idle at %0d and %0d",
           test_name, round, table_reference - desc_reference, last_busy[0], last_busy[1],
           first_idle[0], first_idle[1]);
endtask

// ENABLE written during an abort

// a running job aborted with the next one held, then ENABLE while the abort is in progress
task automatic enable_during_abort();
  rsy_dd_job first;
  rsy_dd_job held;
  rsy_dd_job extra;
  longint unsigned p;
  longint unsigned p_enable;
  longint unsigned resumed;
  bit slverr;
  bit [31:0] value;
  int offers;

  ctl_restart(0, 30);
  slow_memory();
  host.write_ok(RSY_DD_REG_IRQ_ENABLE, 1 << RSY_DD_IRQ_ABORT_DONE);
  first = random_job("aborted", shape(LOG2R + 2, 0, LOG2R, 16 * BEAT_SAMPLES, 0, 2));
  held = random_job("held at the abort", shape(LOG2R + 1, 1, 2, 4 * BEAT_SAMPLES, 1, 1));
  extra = random_job("after ABORT_DONE", shape(LOG2R + 1, 0, LOG2R, 2 * BEAT_SAMPLES, 0, 1));
  host.post_descriptor(first, 0);
  host.post_descriptor(held, 0);
  host.ring_doorbell();
  host.enable(1);
  wait_traffic(first);
  irq_watch = 1;
  ctl_write(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ABORT, p, slverr);
  ctl_write(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ENABLE, p_enable, slverr);
  require(!irq_seen && u_hbm.reads.size() + u_hbm.write_outstanding > 0,
          "the abort completed before ENABLE was written");
  offers = desc_offers.size();

  while (!irq_seen && cycles - p < 40000) @(posedge clk);
  require(irq_seen, "no ABORT_DONE interrupt");
  require(irq_reads_open == 0 && irq_writes_open == 0, $sformatf(
          "ABORT_DONE with %0d reads and %0d writes open", irq_reads_open, irq_writes_open));
  require(ctl_offers_after(p + 2, irq_cycle - 1) == 0, "descriptor read before ABORT_DONE");
  while (desc_offers.size() == offers && cycles - irq_cycle < 200) @(posedge clk);
  require(desc_offers.size() > offers, "no descriptor fetch after ABORT_DONE with ENABLE written");
  resumed = (desc_offers.size() > offers) ? desc_offers[offers] : 0;
  host.read_ok(RSY_DD_REG_STATUS, value);
  require(value[RSY_DD_STS_ABORT_DONE], $sformatf(
          "STATUS 0x%02h after an abort with ENABLE written during it", value));
  host.read_expect(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ENABLE, "CTRL after the abort");

  settle_aborted(first, p);
  host.wait_completion(held);
  require(held.status == RSY_DD_ST_OK, "the held job did not complete OK");
  require(ctl_desc_addresses[ctl_desc_addresses.size()-1] == held.slot, $sformatf(
          "fetch resumed at 0x%0h, the held slot is 0x%0h",
          ctl_desc_addresses[ctl_desc_addresses.size()-1], held.slot));
  host.read_ok(RSY_DD_REG_STATUS, value);
  require(value[RSY_DD_STS_ABORT_DONE], $sformatf("STATUS 0x%02h after the held job", value));

  // a CTRL write without ENABLE leaves the bit, the next that sets ENABLE clears it
  host.enable(0);
  host.read_ok(RSY_DD_REG_STATUS, value);
  require(value[RSY_DD_STS_ABORT_DONE], $sformatf("STATUS 0x%02h after CTRL 0", value));
  host.enable(1);
  host.read_ok(RSY_DD_REG_STATUS, value);
  require(!value[RSY_DD_STS_ABORT_DONE], $sformatf("STATUS 0x%02h after CTRL 1", value));
  irq_watch = 0;
  expect_irq_bits(1 << RSY_DD_IRQ_ABORT_DONE, "abort with ENABLE during it");
  host.post_descriptor(extra);
  host.wait_all();
  host.final_checks();
  require(extra.status == RSY_DD_ST_OK, "the job after ABORT_DONE did not complete OK");
  $display("%0s: abort P %0d, ENABLE P %0d, ABORT_DONE interrupt %0d, fetch %0d, first job status %0d",
           test_name, p, p_enable, irq_cycle, resumed, first.status);
endtask

// An abort while only a descriptor read is open completes when the read returns. ENABLE is
// then written with its PREADY offset cycles from the first cycle of the interrupt.
task automatic enable_at_completion(int offset, int unsigned round, longint unsigned reference,
                                    output longint unsigned done_at, output int landed,
                                    output bit kept);
  rsy_dd_job job;
  longint unsigned lead;
  longint unsigned a;
  longint unsigned p;
  longint unsigned p_enable;
  bit slverr;
  bit [31:0] value;
  string what = $sformatf("ENABLE at ABORT_DONE%0s%0d", offset < 0 ? "" : "+", offset);

  ctl_restart(round, 60);
  job = ctl_job(what);
  host.post_descriptor(job, 0);
  ctl_lead(lead);
  host.ring_doorbell();
  host.enable(1);
  ctl_wait_queue(ctl_desc_accepts, 1, {what, ": descriptor read"});
  a = ctl_desc_accepts[0];
  irq_watch = 1;
  ctl_write(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ABORT, p, slverr);
  landed = 0;
  kept = 0;
  if (reference == 0) begin
    while (!irq_seen && cycles - p < 5000) @(posedge clk);
    require(irq_seen, {what, ": no ABORT_DONE interrupt"});
    done_at = irq_cycle - a;
    progress($sformatf("%0s: descriptor AR %0d, abort P %0d, ABORT_DONE interrupt %0d", what, a,
                       p, irq_cycle));
    return;
  end

  ctl_wait_for(longint'(a) + longint'(reference) + offset, lead, what);
  ctl_write(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ENABLE, p_enable, slverr);
  while (!irq_seen && cycles - p < 5000) @(posedge clk);
  require(irq_seen, {what, ": no ABORT_DONE interrupt"});
  landed = int'(p_enable) - int'(irq_cycle);
  host.read_ok(RSY_DD_REG_STATUS, value);
  kept = value[RSY_DD_STS_ABORT_DONE];
  progress($sformatf("%0s: descriptor AR %0d, abort P %0d, ENABLE P %0d, ABORT_DONE interrupt %0d, STATUS 0x%02h",
                     what, a, p, p_enable, irq_cycle, value));
  require(ctl_offers_after(p + 2, irq_cycle - 1) == 0,
          {what, ": descriptor read before ABORT_DONE"});
  while (ctl_offers_after(p + 2) == 0 && cycles - p_enable < 200) @(posedge clk);
  require(ctl_offers_after(p + 2) > 0, {what, ": no fetch after ABORT_DONE with ENABLE written"});

  // ABORT_DONE rises in the interrupt's first cycle or the one before it
  if (landed <= -3)
    require(kept, $sformatf("%0s: ENABLE PREADY %0d cycles before ABORT_DONE cleared it", what,
                            -landed));
  if (landed >= -1)
    require(!kept, $sformatf("%0s: ENABLE PREADY at ABORT_DONE%0s%0d left it set", what,
                             landed < 0 ? "" : "+", landed));
  expect_irq_bits(1 << RSY_DD_IRQ_ABORT_DONE, what);
  irq_watch = 0;
  host.wait_all();
  host.final_checks();
  require(job.status == RSY_DD_ST_OK, {what, ": the job did not complete OK"});
  if (kept) begin
    host.read_ok(RSY_DD_REG_STATUS, value);
    require(value[RSY_DD_STS_ABORT_DONE], $sformatf("%0s: STATUS 0x%02h after the job", what,
                                                    value));
    host.enable(1);
    host.read_ok(RSY_DD_REG_STATUS, value);
    require(!value[RSY_DD_STS_ABORT_DONE], $sformatf("%0s: STATUS 0x%02h after ENABLE again",
                                                     what, value));
  end
endtask

task automatic test_abort_enable();
  longint unsigned reference;
  longint unsigned unused;
  int landed;
  bit kept;
  int unsigned round = 1;
  string outcome = "";

  enable_during_abort();
  enable_at_completion(0, round++, 0, reference, landed, kept);
  for (int offset = -6; offset <= 2; offset++) begin
    enable_at_completion(offset, round++, reference, unused, landed, kept);
    outcome = {outcome, $sformatf(" %0d:%0s", landed, kept ? "kept" : "cleared")};
  end
  $display("%0s: ENABLE PREADY against the ABORT_DONE interrupt, STATUS.ABORT_DONE after:%0s",
           test_name, outcome);
endtask

// job start against a CTRL write that clears ENABLE

localparam int unsigned START_LATENCY = 30;
localparam int unsigned START_OFFSETS = 6;

typedef struct {
  longint unsigned record_b;
  longint unsigned start;
  longint unsigned first_row;
} start_times_t;

// One run from reset: job A running with job B held behind it, and a CTRL write of 0, or of
// ABORT, with its PREADY offset cycles after the B response of A's record. The reference run has
// no such write and gives the cycles of the free run, counted from ENABLE.
task automatic start_round(bit abort, int unsigned offset, int unsigned round, bit reference,
                           input start_times_t free, output start_times_t seen, output bit ran);
  rsy_dd_job first;
  rsy_dd_job second;
  longint unsigned lead;
  longint unsigned base;
  longint unsigned p;
  longint unsigned p_enable;
  bit slverr;
  bit expect_run;
  string what = reference ? "free run" : $sformatf("%0s with PREADY at the record B + %0d",
                                                   abort ? "ABORT" : "CTRL 0", offset);

  ctl_restart(round, START_LATENCY);
  host.write_ok(RSY_DD_REG_IRQ_ENABLE, 1 << RSY_DD_IRQ_ABORT_DONE);
  first = random_job({what, ", A"}, shape(LOG2R + 1, 0, LOG2R, 4 * BEAT_SAMPLES, 0, 1));
  second = random_job({what, ", B"}, shape(LOG2R + 1, 1, 2, 2 * BEAT_SAMPLES, 1, 1));
  host.post_descriptor(first, 0);
  host.post_descriptor(second, 0);
  ctl_lead(lead);
  host.ring_doorbell();
  host.enable(1);
  base = cycles;
  ran = 0;
  seen = '{0, 0, 0};

  if (reference) begin
    while (!second.record_done && cycles - base < 20000) @(posedge clk);
    host.wait_all();
    host.final_checks();
    require(first.status == RSY_DD_ST_OK && second.status == RSY_DD_ST_OK,
            {what, ": a job did not complete OK"});
    require(second.desc_returned && second.desc_return < first.record_b,
            {what, ": B was not held at A's record B"});
    seen = '{first.record_b - base, start_of(second) - base, second.first_row_offer - base};
    ran = 1;
    return;
  end

  ctl_wait_for(base + free.record_b + offset, lead, what);
  irq_watch = abort;
  ctl_write(RSY_DD_REG_CTRL, abort ? 1 << RSY_DD_CTRL_ABORT : 0, p, slverr);
  require(!slverr, {what, ": the CTRL write returned PSLVERR"});
  require(first.record_done && first.record_b == base + free.record_b, $sformatf(
          "%0s: A's record B moved from %0d to %0d", what, free.record_b,
          first.record_b - base));
  require(p == first.record_b + offset, $sformatf("%0s: PREADY landed at the record B + %0d",
                                                  what, int'(p) - int'(first.record_b)));
  expect_run = base + free.start <= p;

  if (abort) begin
    while (!irq_seen && cycles - p < 20000) @(posedge clk);
    require(irq_seen, {what, ": no ABORT_DONE interrupt"});
    require(ctl_offers_after(p + 2, irq_cycle - 1) == 0,
            {what, ": descriptor AR offered before ABORT_DONE"});
  end else begin
    host.idle(300);
  end
  ran = second.row_read_seen || second.record_offered;
  require(ran == expect_run, $sformatf("%0s: B %0s, its free-run start is at the record B + %0d",
                                       what, ran ? "started" : "did not start",
                                       free.start - free.record_b));
  host.read_expect(RSY_DD_REG_CTRL, 0, {what, ", CTRL"});
  if (ran) begin
    if (abort) settle_aborted(second, p);
    else host.wait_completion(second);
    require(start_of(second) <= p, $sformatf(
            "%0s: B started in cycle %0d, %0d cycles after the PREADY cycle of the write", what,
            start_of(second), start_of(second) - p));
    require(start_of(second) == base + free.start, $sformatf(
            "%0s: B started in cycle %0d, in the free run in %0d", what, start_of(second) - base,
            free.start));

    // an abort can stop B before its first row AR
    require(second.row_read_seen ? second.first_row_offer == base + free.first_row : abort,
            $sformatf("%0s: B's first row AR moved from %0d in the free run", what,
                      free.first_row));
  end else begin
    require(!second.record_offered && host.memory.read32(second.slot) == second.words[31:0],
            {what, ": a record was written over B's slot"});
    host.read_expect(RSY_DD_REG_DESC_HEAD, 1, {what, ", DESC_HEAD with B not started"});
  end
  if (abort) expect_irq_bits(1 << RSY_DD_IRQ_ABORT_DONE, what);
  irq_watch = 0;

  ctl_write(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ENABLE, p_enable, slverr);
  host.wait_all();
  host.final_checks();
  require(first.status == RSY_DD_ST_OK, {what, ": A did not complete OK"});
  if (!ran) begin
    require(second.status == RSY_DD_ST_OK, {what, ": B did not complete OK after ENABLE"});
    require(start_of(second) > p_enable && second.first_row_offer > p_enable, $sformatf(
            "%0s: B started in cycle %0d, ENABLE was written again with PREADY in %0d", what,
            start_of(second), p_enable));
  end else if (!abort) begin
    require(second.status == RSY_DD_ST_OK, {what, ": B did not complete OK"});
  end

  // a held descriptor runs from its copy, and one discarded by the abort is read again
  require(ctl_desc_accepts.size() == (abort && !ran ? 3 : 2), $sformatf(
          "%0s: %0d descriptor reads", what, ctl_desc_accepts.size()));
  if (abort && !ran && ctl_desc_accepts.size() == 3)
    require(ctl_desc_addresses[2] == second.slot && ctl_desc_accepts[2] > p_enable, $sformatf(
            "%0s: the third descriptor read 0x%0h in cycle %0d is not B's slot after ENABLE", what,
            ctl_desc_addresses[2], ctl_desc_accepts[2]));
  progress($sformatf("%0s: record B %0d, PREADY %0d, B %0s, start %0d", what, first.record_b, p,
                     ran ? "ran" : "held", start_of(second)));
endtask

task automatic test_start_enable_clear();
  start_times_t free;
  start_times_t unused;
  bit ran;
  int unsigned round = 0;
  int unsigned ran_count[2] = '{0, 0};
  string outcome[2] = '{"", ""};

  start_round(0, 0, round++, 1, free, free, ran);
  for (int abort = 0; abort < 2; abort++)
  for (int unsigned offset = 0; offset <= START_OFFSETS; offset++) begin
    start_round(abort, offset, round++, 0, free, unused, ran);
    ran_count[abort] += ran;
    outcome[abort] = {outcome[abort], $sformatf(" %0d:%0s", offset, ran ? "ran" : "held")};
  end
  $display("START_ENABLE_CLEAR %0s %0d rounds, B's free-run start at the record B + %0d; CTRL 0:%0s; ABORT:%0s",
           build_name, round, free.start - free.record_b, outcome[0], outcome[1]);
  foreach (ran_count[n])
  require(ran_count[n] > 0 && ran_count[n] <= START_OFFSETS, "the sweep did not cross B's start");
endtask

// table read of a discarded held descriptor

localparam int unsigned DISCARD_TABLE_LAST = 1;
localparam int unsigned DISCARD_TABLE_DUE = 9;
localparam int unsigned DISCARD_FIRST = 4;
localparam int unsigned DISCARD_LAST = 11;
localparam int unsigned DISCARD_ROOM = 16;
localparam int DISCARD_NONE = -1000;

// first offers of the job's table ARs from a cycle on
function automatic void ctl_table_offers_of(rsy_dd_job job, longint unsigned from,
                                            ref longint unsigned offers[$]);
  offers.delete();
  foreach (ctl_table_offers[i])
  if (ctl_table_offers[i] >= from && job.holds_table_read(ctl_table_offer_addresses[i], 1))
    offers.push_back(ctl_table_offers[i]);
endfunction

// One run from reset: job A running and table job B held behind it, and a CTRL write of ABORT,
// or DESC_TAIL written back to B's index, with its PREADY offset cycles after the last beat of
// B's descriptor read. B's first table burst is answered with DECERR, which a dropped read must
// not pass on. Before B is fetched again its table is rewritten, so that a job run on the
// dropped beats shows in its output. With stall set, ARREADY is low for 30 cycles from P + 1, so
// that a table AR offered in P + 1 waits at the port. The reference run has no write and no
// error.
task automatic discard_round(bit abort, bit stall, int unsigned offset, int unsigned round,
                             bit reference,
                             input longint unsigned free_beat, output longint unsigned beat_at,
                             output longint unsigned due, output int first_offer);
  rsy_dd_job first;
  rsy_dd_job second;
  rsy_dd_desc_t desc;
  int unsigned rows[][];
  int unsigned entries[];
  longint unsigned offers[$];
  longint unsigned lead;
  longint unsigned base;
  longint unsigned d;
  longint unsigned p;
  longint unsigned p_resume;
  longint unsigned injected;
  bit slverr;
  string what = reference ? "free run" : $sformatf(
      "%0s with PREADY at the descriptor beat + %0d%0s", abort ? "ABORT" : "DESC_TAIL", offset,
      stall ? ", ARREADY low" : "");

  ctl_restart(round, START_LATENCY);
  host.write_ok(RSY_DD_REG_IRQ_ENABLE, 1 << RSY_DD_IRQ_ABORT_DONE);
  first = random_job({what, ", A"}, shape(LOG2R + 2, 0, LOG2R, 4 * BEAT_SAMPLES, 0, 1));
  desc = shape(LOG2R + 1, 0, LOG2R, 2 * BEAT_SAMPLES, 0, LOG2R);
  desc.len += DISCARD_ROOM;
  desc.in_pitch = (longint'(desc.len) * 2 + 63) / 64 * 64;
  desc.use_table = 1;
  entries = new[1 << desc.c];
  foreach (entries[r]) entries[r] = rnd.range(0, DISCARD_ROOM);
  random_rows(1 << desc.c, desc.len, 0, 65535, rows);
  second = place({what, ", B"}, desc, rows, entries);
  host.post_descriptor(first, 0);
  host.post_descriptor(second, 0);
  injected = u_hbm.injected_errors;
  if (!reference)
    u_hbm.inject_read_error(1, DECERR, -1, RSY_DD_TABLE_ID, RSY_DD_TABLE_ID,
                            second.desc.table_base,
                            second.desc.table_base + second.table_bytes());
  ctl_lead(lead);
  host.ring_doorbell();
  host.enable(1);
  base = cycles;
  first_offer = DISCARD_NONE;
  beat_at = 0;
  due = 0;

  if (reference) begin
    while (!second.record_done && cycles - base < 20000) @(posedge clk);
    host.wait_all();
    host.final_checks();
    require(first.status == RSY_DD_ST_OK && second.status == RSY_DD_ST_OK,
            {what, ": a job did not complete OK"});
    require(ctl_desc_lasts.size() == 2, {what, ": B's descriptor was not read once"});
    if (ctl_desc_lasts.size() < 2) return;
    d = ctl_desc_lasts[1];
    ctl_table_offers_of(second, d, offers);
    require(offers.size() > 0, {what, ": B's table was not read"});
    if (offers.size() == 0) return;
    beat_at = d - base;
    due = offers[0] - d;
    require(due == DISCARD_TABLE_DUE, $sformatf(
            "%0s: B's first table AR first offered %0d cycles after its descriptor's last beat",
            what, due));
    require(first.record_offer > offers[0] + DISCARD_LAST, $sformatf(
            "%0s: A's record AW at %0d, too soon after B's first table AR at %0d", what,
            first.record_offer, offers[0]));
    return;
  end

  ctl_wait_for(base + free_beat + offset, lead, what);
  irq_watch = abort;

  // the memory draws ARREADY for cycle P + 1 at the edge that ends P, so it is lowered a
  // cycle ahead of the write's PREADY
  if (stall)
    fork
      begin
        do @(posedge clk); while (cycles + 1 < base + free_beat + offset);
        #1 u_hbm.set_ready(0, 100, 100);
      end
    join_none
  ctl_write(abort ? RSY_DD_REG_CTRL : RSY_DD_REG_DESC_TAIL,
            abort ? 1 << RSY_DD_CTRL_ABORT : 32'(second.index), p, slverr);
  if (stall) begin
    host.idle(30);
    u_hbm.set_ready(100, 100, 100);
  end
  require(!slverr, {what, ": the write returned PSLVERR"});
  require(ctl_desc_lasts.size() == 2 && ctl_desc_lasts[1] == base + free_beat, $sformatf(
          "%0s: B's descriptor beat moved from %0d", what, free_beat));
  require(p == base + free_beat + offset, $sformatf("%0s: PREADY landed at the beat + %0d", what,
                                                    int'(p - base) - int'(free_beat)));
  require(!first.record_offered, {what, ": A offered its record before the write"});
  d = base + free_beat;

  if (abort) begin
    while (!irq_seen && cycles - p < 20000) @(posedge clk);
    require(irq_seen, {what, ": no ABORT_DONE interrupt"});
    settle_aborted(first, p);
  end else begin
    host.wait_completion(first);
    require(first.status == RSY_DD_ST_OK, {what, ": A did not complete OK"});
    while (ctl_table_lasts.size() < ctl_table_accepts.size() && cycles - p < 5000)
      @(posedge clk);
    host.idle(100);
  end

  // B's table ARs up to this point, all of them before its fetch again
  ctl_table_offers_of(second, d, offers);
  if (offers.size() > 0) first_offer = int'(offers[0]) - int'(p);
  foreach (offers[i])
  require(offers[i] <= p + DISCARD_TABLE_LAST, $sformatf(
          "%0s: a table AR of the discarded descriptor first offered in cycle P + %0d", what,
          offers[i] - p));
  if (d + DISCARD_TABLE_DUE <= p && !stall)
    require(offers.size() > 0 && offers[0] == d + DISCARD_TABLE_DUE, $sformatf(
            "%0s: B's first table AR, due before the write, not offered in its cycle", what));
  require(ctl_table_lasts.size() == ctl_table_accepts.size(), $sformatf(
          "%0s: %0d table reads accepted, %0d returned", what, ctl_table_accepts.size(),
          ctl_table_lasts.size()));
  if (stall && offers.size() > 0 && offers[0] == p + 1)
    require(count_after(ctl_table_accepts, p, p + 1) == 0 && count_after(ctl_table_accepts, p)
            == 1, {what, ": the table AR offered in P + 1 did not wait at the port"});
  require(u_hbm.injected_errors - injected == (offers.size() > 0), $sformatf(
          "%0s: %0d table errors injected with %0d table ARs of B", what,
          u_hbm.injected_errors - injected, offers.size()));
  require(!second.row_read_seen && !second.record_offered
          && host.memory.read32(second.slot) == second.words[31:0],
          {what, ": the discarded descriptor ran"});
  host.read_expect(RSY_DD_REG_DESC_HEAD, 1, {what, ", DESC_HEAD"});
  if (abort) expect_irq_bits(1 << RSY_DD_IRQ_ABORT_DONE, what);
  irq_watch = 0;

  // a new table, and B posted or enabled again
  u_hbm.clear_injections();
  foreach (entries[r]) entries[r] = (entries[r] + 1 + rnd.range(0, DISCARD_ROOM - 1))
      % (DISCARD_ROOM + 1);
  host.write_table(second.desc.table_base, entries);
  second.model = new(second.desc);
  second.model.set_offsets(entries);
  second.model.compute(rows);
  second.allowed_status = 8'(1) << second.model.status;
  second.table_reads.delete();
  if (abort) ctl_write(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ENABLE, p_resume, slverr);
  else ctl_write(RSY_DD_REG_DESC_TAIL, 32'(host.tail), p_resume, slverr);
  host.wait_all();
  host.final_checks();
  require(second.status == RSY_DD_ST_OK, {what, ": B did not complete OK when fetched again"});
  require(ctl_desc_accepts.size() == 3 && ctl_desc_addresses[2] == second.slot
          && ctl_desc_accepts[2] > p_resume, $sformatf(
          "%0s: %0d descriptor reads, B's slot not read again after the resuming write", what,
          ctl_desc_accepts.size()));
  progress($sformatf("%0s: descriptor beat %0d, PREADY %0d, first table AR of B at P%0s%0d", what,
                     d, p, first_offer < 0 ? "" : "+", first_offer));
endtask

task automatic test_table_discard();
  longint unsigned free_beat;
  longint unsigned due;
  longint unsigned unused;
  int first_offer;
  int unsigned round = 0;
  string names[4] = '{"DESC_TAIL", "ABORT", "DESC_TAIL with ARREADY low",
                      "ABORT with ARREADY low"};
  string outcome[4] = '{"", "", "", ""};

  discard_round(0, 0, 0, round++, 1, 0, free_beat, due, first_offer);
  for (int kind = 0; kind < 4; kind++)
  for (int unsigned offset = DISCARD_FIRST; offset <= DISCARD_LAST; offset++) begin
    discard_round(kind[0], kind[1], offset, round++, 0, free_beat, unused, unused, first_offer);
    outcome[kind] = {outcome[kind], (first_offer == DISCARD_NONE) ? $sformatf(" %0d:none", offset)
                     : $sformatf(" %0d:P%0s%0d", offset, first_offer < 0 ? "" : "+",
                                 first_offer)};
  end
  $display("TABLE_DISCARD %0s %0d rounds, B's first table AR %0d cycles after its descriptor beat",
           build_name, round, due);
  foreach (names[kind])
  $display("TABLE_DISCARD %0s: first table AR of B for PREADY at the beat + n:%0s", names[kind],
           outcome[kind]);
endtask

task automatic run_ctl_tests(input string name, output bit handled);
  handled = 1;
  case (name)
    "desc_withdraw": test_desc_withdraw();
    "desc_error_abort": test_desc_error_abort();
    "table_busy": test_table_busy();
    "abort_enable": test_abort_enable();
    "start_enable_clear": test_start_enable_clear();
    "table_discard": test_table_discard();
    default: handled = 0;
  endcase
endtask

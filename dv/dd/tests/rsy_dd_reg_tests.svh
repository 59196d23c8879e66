// register tests, included in the body of rsy_dd_tb after rsy_dd_error_tests.svh

typedef enum int {
  ACCESS_RO,
  ACCESS_RW,
  ACCESS_W1C,
  ACCESS_CTRL,
  ACCESS_SIZE
} access_kind_t;

typedef struct {
  bit [15:0] address;
  string name;
  access_kind_t kind;
  bit [31:0] reset;
  bit [31:0] writable;
} register_t;

localparam bit [31:0] CONFIG_VALUE = RSY_DD_R | (RSY_DD_C_LOG2_MAX << 8)
    | (RSY_DD_LEN_LOG2_MAX << 16) | (RSY_DD_BEAT_BYTES << 24);

function automatic void register_map(ref register_t map[$]);
  map.delete();
  map.push_back('{RSY_DD_REG_ID, "ID", ACCESS_RO, RSY_DD_ID_BASE | RSY_DD_BUILD_ID, 0});
  map.push_back('{RSY_DD_REG_CONFIG, "CONFIG", ACCESS_RO, CONFIG_VALUE, 0});
  map.push_back('{RSY_DD_REG_CTRL, "CTRL", ACCESS_CTRL, 0, 32'h1});
  map.push_back('{RSY_DD_REG_STATUS, "STATUS", ACCESS_RO, 1 << RSY_DD_STS_IDLE, 0});
  map.push_back('{RSY_DD_REG_IRQ_STATUS, "IRQ_STATUS", ACCESS_W1C, 0, 32'hf});
  map.push_back('{RSY_DD_REG_IRQ_ENABLE, "IRQ_ENABLE", ACCESS_RW, 0, 32'hf});
  map.push_back('{RSY_DD_REG_DESC_BASE_LO, "DESC_BASE_LO", ACCESS_RW, 0, 32'hffff_ffc0});
  map.push_back('{RSY_DD_REG_DESC_BASE_HI, "DESC_BASE_HI", ACCESS_RW, 0, 32'hff});
  map.push_back('{RSY_DD_REG_DESC_SIZE, "DESC_SIZE", ACCESS_SIZE, RSY_DD_DESC_SIZE_RESET, 32'hf});
  map.push_back('{RSY_DD_REG_DESC_TAIL, "DESC_TAIL", ACCESS_RW, 0, 32'hffff});
  map.push_back('{RSY_DD_REG_DESC_HEAD, "DESC_HEAD", ACCESS_RO, 0, 0});
  map.push_back('{RSY_DD_REG_JOBS, "JOBS", ACCESS_RO, 0, 0});
  map.push_back('{RSY_DD_REG_READ_ERRORS, "READ_ERRORS", ACCESS_RO, 0, 0});
  map.push_back('{RSY_DD_REG_WRITE_ERRORS, "WRITE_ERRORS", ACCESS_RO, 0, 0});
  map.push_back('{RSY_DD_REG_OUT_SAMPLES_LO, "OUT_SAMPLES_LO", ACCESS_RO, 0, 0});
  map.push_back('{RSY_DD_REG_OUT_SAMPLES_HI, "OUT_SAMPLES_HI", ACCESS_RO, 0, 0});
  map.push_back('{RSY_DD_REG_SAT_SAMPLES_LO, "SAT_SAMPLES_LO", ACCESS_RO, 0, 0});
  map.push_back('{RSY_DD_REG_SAT_SAMPLES_HI, "SAT_SAMPLES_HI", ACCESS_RO, 0, 0});
  map.push_back('{RSY_DD_REG_BUSY_LO, "BUSY_LO", ACCESS_RO, 0, 0});
  map.push_back('{RSY_DD_REG_BUSY_HI, "BUSY_HI", ACCESS_RO, 0, 0});
  map.push_back('{RSY_DD_REG_WAIT_RING_LO, "WAIT_RING_LO", ACCESS_RO, 0, 0});
  map.push_back('{RSY_DD_REG_WAIT_RING_HI, "WAIT_RING_HI", ACCESS_RO, 0, 0});
  map.push_back('{RSY_DD_REG_WAIT_OUT_LO, "WAIT_OUT_LO", ACCESS_RO, 0, 0});
  map.push_back('{RSY_DD_REG_WAIT_OUT_HI, "WAIT_OUT_HI", ACCESS_RO, 0, 0});
endfunction

task automatic expect_access(bit write, bit [15:0] address, bit [31:0] data, bit error,
                             bit [31:0] expected, string what, input bit [3:0] strobes = 4'hf,
                             bit [2:0] protection = 3'b000);
  bit [31:0] rdata;
  bit slverr;
  host.apb.access(write, address, data, rdata, slverr, strobes, protection);
  if (slverr != error)
    fail($sformatf("%0s: %0s 0x%04h gives PSLVERR %0b", what, write ? "write" : "read", address,
                   slverr));
  if (!write && rdata != expected)
    fail($sformatf("%0s: read 0x%04h gives 0x%08h, expected 0x%08h", what, address, rdata,
                   expected));
endtask

// every register at the values given
task automatic expect_registers(ref register_t map[$], input string what);
  foreach (map[i]) expect_access(0, map[i].address, 0, 0, map[i].reset,
                                 $sformatf("%0s, %0s", what, map[i].name));
endtask

task automatic test_register_map();
  register_t map[$];
  bit [15:0] unmapped[$] = '{16'h002c, 16'h0030, 16'h0034, 16'h0038, 16'h003c, 16'h004c,
                             16'h0078, 16'h007c, 16'h0080, 16'h00fc, 16'h0100, 16'h0400,
                             16'h8000, 16'hfffc};
  bit [31:0] value;
  register_map(map);

  // reset values, then the low address bits ignored
  expect_registers(map, "reset");
  expect_access(0, RSY_DD_REG_ID | 16'h3, 0, 0, map[0].reset, "ID at byte 3");
  expect_access(0, RSY_DD_REG_CONFIG | 16'h1, 0, 0, CONFIG_VALUE, "CONFIG at byte 1");

  // unmapped addresses fail, read 0 and change nothing
  foreach (unmapped[i]) begin
    expect_access(0, unmapped[i], 0, 1, 0, "unmapped");
    expect_access(1, unmapped[i], 32'hffff_ffff, 1, 0, "unmapped");
    expect_access(0, unmapped[i] | 16'h2, 0, 1, 0, "unmapped");
  end

  // read-only registers refuse writes
  foreach (map[i])
  if (map[i].kind == ACCESS_RO) expect_access(1, map[i].address, 32'hffff_ffff, 1, 0, map[i].name);
  expect_registers(map, "after refused writes");

  // read-write fields, whole registers whatever the strobes and protection
  foreach (map[i])
  if (map[i].kind == ACCESS_RW) begin
    expect_access(1, map[i].address, 32'hffff_ffff, 0, 0, map[i].name, 4'h0, 3'b111);
    expect_access(0, map[i].address, 0, 0, map[i].writable, map[i].name);
    expect_access(1, map[i].address | 16'h2, 32'h5a5a_a5a5, 0, 0, map[i].name, 4'h1, 3'b010);
    expect_access(0, map[i].address, 0, 0, 32'h5a5a_a5a5 & map[i].writable, map[i].name);
    expect_access(1, map[i].address, 0, 0, 0, map[i].name);
    expect_access(0, map[i].address, 0, 0, 0, map[i].name);
  end

  // DESC_SIZE takes 1 to 15 and nothing else
  for (int unsigned size = 0; size <= 17; size++) begin
    bit good = size >= 1 && size <= 15;
    expect_access(1, RSY_DD_REG_DESC_SIZE, size, !good, 0, $sformatf("DESC_SIZE %0d", size));
    if (good) expect_access(0, RSY_DD_REG_DESC_SIZE, 0, 0, size, "DESC_SIZE");
  end
  expect_access(1, RSY_DD_REG_DESC_SIZE, 32'hffff_ffff, 1, 0, "DESC_SIZE all ones");
  expect_access(1, RSY_DD_REG_DESC_SIZE, 32'h0000_0013, 1, 0, "DESC_SIZE 19");
  expect_access(0, RSY_DD_REG_DESC_SIZE, 0, 0, 15, "DESC_SIZE after refusals");

  // a ring register write clears the pointers
  host.write_ok(RSY_DD_REG_DESC_TAIL, 32'h1234);
  host.read_expect(RSY_DD_REG_DESC_TAIL, 32'h1234, "DESC_TAIL");
  host.write_ok(RSY_DD_REG_DESC_BASE_HI, 32'h3);
  host.read_expect(RSY_DD_REG_DESC_TAIL, 0, "DESC_TAIL after DESC_BASE_HI");
  host.write_ok(RSY_DD_REG_DESC_TAIL, 32'h0042);
  host.write_ok(RSY_DD_REG_DESC_SIZE, 1);
  host.read_expect(RSY_DD_REG_DESC_TAIL, 0, "DESC_TAIL after DESC_SIZE");
  host.write_ok(RSY_DD_REG_DESC_TAIL, 32'h0007);
  host.write_ok(RSY_DD_REG_DESC_BASE_LO, 0);
  host.read_expect(RSY_DD_REG_DESC_TAIL, 0, "DESC_TAIL after DESC_BASE_LO");
  host.write_ok(RSY_DD_REG_DESC_BASE_HI, 0);

  // IRQ_STATUS bits are set only by events
  expect_access(1, RSY_DD_REG_IRQ_STATUS, 32'hffff_ffff, 0, 0, "IRQ_STATUS");
  expect_access(0, RSY_DD_REG_IRQ_STATUS, 0, 0, 0, "IRQ_STATUS after writing ones");

  // CTRL: ENABLE reads back, ABORT reads 0 and on an idle engine ends at once
  host.write_ok(RSY_DD_REG_CTRL, 32'hffff_fffd);
  host.read_expect(RSY_DD_REG_CTRL, 1, "CTRL with every bit but ABORT written");
  host.read_ok(RSY_DD_REG_STATUS, value);
  require(!value[RSY_DD_STS_IDLE], $sformatf("STATUS 0x%02h idle with ENABLE set", value));
  host.write_ok(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ABORT);
  host.read_expect(RSY_DD_REG_CTRL, 0, "CTRL after ABORT");
  host.idle(20);
  host.read_expect(RSY_DD_REG_STATUS, (1 << RSY_DD_STS_IDLE) | (1 << RSY_DD_STS_ABORT_DONE),
                   "STATUS after an idle abort");
  host.read_expect(RSY_DD_REG_IRQ_STATUS, 1 << RSY_DD_IRQ_ABORT_DONE, "IRQ_STATUS after abort");
  host.write_ok(RSY_DD_REG_IRQ_STATUS, 32'h0);
  host.read_expect(RSY_DD_REG_IRQ_STATUS, 1 << RSY_DD_IRQ_ABORT_DONE, "IRQ_STATUS after 0");
  host.write_ok(RSY_DD_REG_IRQ_STATUS, 1 << RSY_DD_IRQ_ABORT_DONE);
  host.read_expect(RSY_DD_REG_IRQ_STATUS, 0, "IRQ_STATUS after its clear");
  host.write_ok(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ENABLE);
  host.read_expect(RSY_DD_REG_STATUS, 0, "STATUS once ENABLE clears ABORT_DONE");
  host.write_ok(RSY_DD_REG_CTRL, 0);
  host.idle(4);

  // everything back at reset values but DESC_SIZE
  foreach (map[i]) if (map[i].kind == ACCESS_SIZE) map[i].reset = 1;
  expect_registers(map, "at the end");
  require(!irq, "irq high with nothing enabled");
endtask

// ring registers are refused unless the engine is idle, DESC_TAIL never
task automatic expect_ring_refused(string what);
  bit [31:0] base_lo;
  bit [31:0] base_hi;
  bit [31:0] size;
  host.read_ok(RSY_DD_REG_DESC_BASE_LO, base_lo);
  host.read_ok(RSY_DD_REG_DESC_BASE_HI, base_hi);
  host.read_ok(RSY_DD_REG_DESC_SIZE, size);
  expect_access(1, RSY_DD_REG_DESC_BASE_LO, base_lo ^ 32'h40, 1, 0, what);
  expect_access(1, RSY_DD_REG_DESC_BASE_HI, base_hi ^ 32'h1, 1, 0, what);
  expect_access(1, RSY_DD_REG_DESC_SIZE, (size % 15) + 1, 1, 0, what);
  expect_access(0, RSY_DD_REG_DESC_BASE_LO, 0, 0, base_lo, what);
  expect_access(0, RSY_DD_REG_DESC_BASE_HI, 0, 0, base_hi, what);
  expect_access(0, RSY_DD_REG_DESC_SIZE, 0, 0, size, what);
endtask

task automatic test_ring_busy();
  rsy_dd_job jobs[$];
  rsy_dd_job running;
  bit [31:0] status;
  busy_memory();
  start_engine(3);

  // enabled with nothing to do is not idle
  host.read_ok(RSY_DD_REG_STATUS, status);
  require(!status[RSY_DD_STS_IDLE] && !status[RSY_DD_STS_BUSY], $sformatf(
          "STATUS 0x%02h, enabled and empty", status));
  expect_ring_refused("enabled, no job");

  // a job running, ENABLE on and then off
  running = random_job("running", shape(LOG2R + 2, 0, LOG2R, 8 * BEAT_SAMPLES, 0, 2));
  host.post_descriptor(running);
  while (u_dut.job_active !== 1'b1) @(posedge clk);
  host.read_ok(RSY_DD_REG_STATUS, status);
  require(status[RSY_DD_STS_BUSY], $sformatf("STATUS 0x%02h with a job running", status));
  expect_ring_refused("job running");
  host.enable(0);
  host.read_ok(RSY_DD_REG_STATUS, status);
  if (status[RSY_DD_STS_BUSY]) expect_ring_refused("ENABLE clear, job running");
  else fail("the job ended before ENABLE was cleared");
  host.wait_completion(running);
  wait_status(RSY_DD_STS_IDLE, 1, "after the job");
  require(running.status == RSY_DD_ST_OK, "the job stopped when ENABLE was cleared");

  // idle: the ring moves, and the tail doorbell works whenever
  host.setup_ring(4);
  host.enable(1);
  for (int n = 0; n < 3; n++) jobs.push_back(random_job($sformatf("after the move %0d", n),
                                                       shape(LOG2R + 1, 1, 2, 2 * BEAT_SAMPLES,
                                                             n % 2, 1)));
  host.post_descriptor(jobs[0]);
  while (u_dut.job_active !== 1'b1) @(posedge clk);
  host.post_descriptor(jobs[1]);
  host.post_descriptor(jobs[2]);
  finish_jobs();
endtask

// interrupt bits against their events

int unsigned event_round = 0;

// from reset: one invalid descriptor, a harmless IRQ_STATUS write soon after ENABLE to time
// the APB path, then a clearing write at offset cycles after ENABLE (none when offset is 0)
task automatic irq_round(longint unsigned offset, output longint unsigned done_at,
                         output longint unsigned error_at, output longint unsigned clear_at,
                         output longint unsigned write_delay, output bit [31:0] after);
  rsy_dd_job broken;
  rsy_dd_desc_t desc = shape(C_MIN, 0, 1, BEAT_SAMPLES, 0, 0);
  longint unsigned base;
  longint unsigned issue;
  restart_block(4, event_round++);
  busy_memory();
  host.setup_ring(2);
  host.write_ok(RSY_DD_REG_IRQ_ENABLE, (1 << RSY_DD_IRQ_DONE) | (1 << RSY_DD_IRQ_JOB_ERROR));
  desc.tout = 0;
  desc.in_base = host.allocate(4096);
  desc.out_base = host.allocate(4096);
  broken = new("invalid", desc);
  host.post_descriptor(broken, 1);
  host.enable(1);
  base = cycles;
  issue = cycles;
  host.write_ok(RSY_DD_REG_IRQ_STATUS, 0);
  #1;
  write_delay = status_clears[0] - issue;
  if (offset != 0) begin
    wait_cycles_until(base + offset);
    host.write_ok(RSY_DD_REG_IRQ_STATUS, 32'hf);
    #1;
  end
  host.wait_all();
  host.read_ok(RSY_DD_REG_IRQ_STATUS, after);
  require(irq == |(after[3:0] & 4'h3), $sformatf("irq %0b with IRQ_STATUS 0x%0h", irq, after));
  done_at = (done_events.size() > 0) ? done_events[0] - base : 0;
  error_at = (error_events.size() > 0) ? error_events[0] - base : 0;
  clear_at = (status_clears.size() > 1) ? status_clears[1] - base : 0;
endtask

task automatic test_irq_clear();
  longint unsigned done_at;
  longint unsigned error_at;
  longint unsigned clear_at;
  longint unsigned delay;
  longint unsigned done_free;
  bit [31:0] after;
  bit met = 0;

  irq_round(0, done_free, error_at, clear_at, delay, after);
  require(done_free > 0 && error_at > 0, "no DONE or JOB_ERROR event");
  require(after[RSY_DD_IRQ_DONE] && after[RSY_DD_IRQ_JOB_ERROR], $sformatf(
          "IRQ_STATUS 0x%0h after an invalid job", after));

  // the clear's PREADY from three cycles before the event to three after
  for (int delta = -3; delta <= 3; delta++) begin
    irq_round(longint'(done_free) + delta - longint'(delay), done_at, error_at, clear_at, delay,
              after);
    require(clear_at != 0, "the clearing write was not seen");
    if (clear_at == done_at) met = 1;
    require(after[RSY_DD_IRQ_DONE] == (clear_at <= done_at), $sformatf(
            "clear in cycle %0d, DONE event in %0d: IRQ_STATUS 0x%0h", clear_at, done_at, after));
    require(after[RSY_DD_IRQ_JOB_ERROR] == (clear_at <= error_at), $sformatf(
            "clear in cycle %0d, JOB_ERROR event in %0d: IRQ_STATUS 0x%0h", clear_at, error_at,
            after));
  end
  require(met, "no round put the clear in the event's cycle");
  $display("%0s: %0d rounds, DONE event %0d cycles after ENABLE, clears from %0d to %0d", test_name,
           event_round, done_free, done_free - 3, done_free + 3);

  // irq follows status and enable
  host.write_ok(RSY_DD_REG_IRQ_ENABLE, 0);
  host.read_ok(RSY_DD_REG_IRQ_STATUS, after);
  if (after[3:0] == 0) begin
    host.write_ok(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ABORT);
    host.idle(20);
    host.read_ok(RSY_DD_REG_IRQ_STATUS, after);
  end
  require(after[3:0] != 0, "no IRQ_STATUS bit to test the enable with");
  host.idle(2);
  require(!irq, "irq high with IRQ_ENABLE 0");
  for (int unsigned b = 0; b < RSY_DD_IRQ_W; b++) begin
    host.write_ok(RSY_DD_REG_IRQ_ENABLE, 1 << b);
    @(posedge clk);
    require(irq == after[b], $sformatf("irq %0b with IRQ_STATUS 0x%0h and enable bit %0d", irq,
                                       after, b));
  end
  host.write_ok(RSY_DD_REG_IRQ_ENABLE, 32'hf);
  host.write_ok(RSY_DD_REG_IRQ_STATUS, after);
  @(posedge clk);
  require(!irq, "irq high after every bit was cleared");
  host.read_expect(RSY_DD_REG_IRQ_STATUS, 0, "IRQ_STATUS after its clear");
endtask

// counters against the testbench's own counts

longint unsigned busy_count = 0;
longint unsigned wait_ring_count = 0;
longint unsigned wait_out_count = 0;

always @(posedge clk) begin
  if (in_reset) begin
    busy_count = 0;
    wait_ring_count = 0;
    wait_out_count = 0;
  end else begin
    if (u_dut.job_active === 1'b1) busy_count++;
    if (u_dut.tree_wait_ring === 1'b1) wait_ring_count++;
    if (u_dut.tree_wait_out === 1'b1) wait_out_count++;
  end
end

task automatic expect_counter(bit [15:0] low_address, longint unsigned expected, string what);
  longint unsigned value;
  host.read64(low_address, value);
  if (value != expected) fail($sformatf("%0s reads %0d, the testbench counts %0d", what, value,
                                        expected));
endtask

task automatic test_counters();
  rsy_dd_job jobs[$];
  rsy_dd_job range_failure;
  rsy_dd_job read_failure;
  rsy_dd_job write_failure;
  rsy_dd_job broken;
  rsy_dd_desc_t desc;
  longint unsigned saturated = 0;
  int unsigned read_errors = 0;
  int unsigned write_errors = 0;
  busy_memory();
  u_hbm.set_ready(80, 30, 30);
  start_engine(4, 1);

  // saturating jobs, then RANGE, read error, write error and invalid jobs that saturate nothing
  for (int unsigned k = 1; k <= LOG2R; k++) begin
    int unsigned rows[][];
    desc = shape(LOG2R + 1, 0, k, 2 * BEAT_SAMPLES, 0, 0);
    random_rows(1 << desc.c, desc.len, (65536 >> k) - 200, (65536 >> k) + 200, rows);
    jobs.push_back(place($sformatf("saturating k %0d", k), desc, rows, no_entries));
  end
  range_failure = range_job("RANGE", LOG2R, 0, 1, 0);
  jobs.push_back(range_failure);
  read_failure = random_job("read error", shape(LOG2R + 2, 0, LOG2R, 2 * BEAT_SAMPLES, 0,
                                                LOG2R));
  read_failure.allowed_status = 1 << RSY_DD_ST_READ_ERROR;
  u_hbm.inject_read_error(rnd.range(4, 30), SLVERR, -1, 0, RSY_DD_RD_TAGS - 1,
                          read_failure.desc.in_base,
                          read_failure.desc.in_base + input_bytes(read_failure.desc));
  jobs.push_back(read_failure);
  write_failure = random_job("write error", shape(LOG2R + 2, 0, LOG2R, 2 * BEAT_SAMPLES, 1, 0));
  write_failure.allowed_status = 1 << RSY_DD_ST_WRITE_ERROR;
  u_hbm.inject_write_error(rnd.range(2, 20), DECERR, write_failure.desc.out_base,
                           write_failure.desc.out_base + output_bytes(write_failure.desc));
  jobs.push_back(write_failure);
  desc = shape(C_MIN, 0, 1, BEAT_SAMPLES, 0, 0);
  desc.shift = 16;
  desc.in_base = host.allocate(4096);
  desc.out_base = host.allocate(4096);
  broken = new("invalid", desc);
  jobs.push_back(broken);
  jobs.push_back(random_job("last", shape(LOG2R + 1, 1, 2, 4 * BEAT_SAMPLES, 0, 0)));
  foreach (jobs[j]) begin
    if (jobs[j] == read_failure || jobs[j] == write_failure || jobs[j] == range_failure) begin
      require(jobs[j].model.saturated() == 0, $sformatf("%0s saturates", jobs[j].name));
    end else if (jobs[j].model.rule == 0) begin
      saturated += jobs[j].model.saturated();
    end
  end
  require(saturated > 0, "no job saturates");
  post_all(jobs);
  finish_jobs();

  foreach (jobs[j]) begin
    if (jobs[j].status == RSY_DD_ST_READ_ERROR) read_errors++;
    if (jobs[j].status == RSY_DD_ST_WRITE_ERROR) write_errors++;
  end
  require(read_errors == 1 && write_errors == 1, $sformatf("%0d read and %0d write errors",
                                                           read_errors, write_errors));
  require(busy_count > 0 && wait_ring_count > 0 && wait_out_count > 0, $sformatf(
          "busy %0d, ring waits %0d, output waits %0d: a count to compare is zero", busy_count,
          wait_ring_count, wait_out_count));
  host.read_expect(RSY_DD_REG_JOBS, jobs.size(), "JOBS");
  host.read_expect(RSY_DD_REG_READ_ERRORS, 1, "READ_ERRORS");
  host.read_expect(RSY_DD_REG_WRITE_ERRORS, 1, "WRITE_ERRORS");
  expect_counter(RSY_DD_REG_OUT_SAMPLES_LO, monitor.out_w_beats * DD_S, "OUT_SAMPLES");
  expect_counter(RSY_DD_REG_SAT_SAMPLES_LO, saturated, "SAT_SAMPLES");
  expect_counter(RSY_DD_REG_BUSY_LO, busy_count, "BUSY");
  expect_counter(RSY_DD_REG_WAIT_RING_LO, wait_ring_count, "WAIT_RING");
  expect_counter(RSY_DD_REG_WAIT_OUT_LO, wait_out_count, "WAIT_OUT");
  $display("%0s: busy %0d, ring waits %0d, output waits %0d, %0d samples, %0d saturated",
           test_name, busy_count, wait_ring_count, wait_out_count, monitor.out_w_beats * DD_S,
           saturated);
endtask

// the low halves preset close to a carry through the hierarchy, then a job carries them
task automatic test_counter_carry();
  rsy_dd_job job;
  rsy_dd_job running;
  rsy_dd_desc_t desc;
  int unsigned rows[][];
  longint unsigned out_base;
  longint unsigned sat_base;
  longint unsigned busy_base;
  longint unsigned ring_base;
  longint unsigned wait_base;
  longint unsigned beats_before;
  longint unsigned value;
  bit [31:0] low;
  bit [31:0] high;
  bit [31:0] held;
  busy_memory();
  u_hbm.set_ready(80, 30, 30);
  start_engine(3);
  host.idle(10);

  // idle, so no event is on its way into a counter
  @(negedge clk);
  out_base = 64'hffff_ffff - DD_S;
  sat_base = 64'hffff_ffff;
  busy_base = 64'hffff_ffff - 64;
  ring_base = 64'hffff_ffff;
  wait_base = 64'hffff_ffff;
  u_dut.u_regs.u_out_samples.low_q = out_base[31:0];
  u_dut.u_regs.u_sat_samples.low_q = sat_base[31:0];
  u_dut.u_regs.u_busy.low_q = busy_base[31:0];
  u_dut.u_regs.u_wait_ring.low_q = ring_base[31:0];
  u_dut.u_regs.u_wait_out.low_q = wait_base[31:0];
  busy_base -= busy_count;
  ring_base -= wait_ring_count;
  wait_base -= wait_out_count;
  beats_before = monitor.out_w_beats;

  desc = shape(LOG2R + 1, 0, LOG2R, 4 * BEAT_SAMPLES, 0, 0);
  random_rows(1 << desc.c, desc.len, (65536 >> LOG2R) - 100, (65536 >> LOG2R) + 100, rows);
  job = place("carry", desc, rows, no_entries);
  require(job.model.saturated() > 0, "the carry job does not saturate");
  host.post_descriptor(job);
  host.wait_completion(job);
  host.idle(20);
  expect_counter(RSY_DD_REG_OUT_SAMPLES_LO, out_base + (monitor.out_w_beats - beats_before) * DD_S,
                 "OUT_SAMPLES across the carry");
  expect_counter(RSY_DD_REG_SAT_SAMPLES_LO, sat_base + job.model.saturated(),
                 "SAT_SAMPLES across the carry");
  expect_counter(RSY_DD_REG_BUSY_LO, busy_base + busy_count, "BUSY across the carry");
  expect_counter(RSY_DD_REG_WAIT_RING_LO, ring_base + wait_ring_count,
                 "WAIT_RING across the carry");
  expect_counter(RSY_DD_REG_WAIT_OUT_LO, wait_base + wait_out_count, "WAIT_OUT across the carry");
  require(busy_base + busy_count > 64'hffff_ffff && ring_base + wait_ring_count > 64'hffff_ffff
          && wait_base + wait_out_count > 64'hffff_ffff, "a counter did not reach its carry");

  // a LO read holds HI, so a carry between the two reads does not tear the value
  running = random_job("running", shape(LOG2R + 2, 0, LOG2R, 8 * BEAT_SAMPLES, 0, 2));
  host.post_descriptor(running);
  while (u_dut.job_active !== 1'b1) @(posedge clk);
  repeat (4) @(posedge clk);
  @(negedge clk);
  u_dut.u_regs.u_busy.low_q = 32'hffff_ffff - 24;
  host.read_ok(RSY_DD_REG_BUSY_LO, low);
  held = u_dut.u_regs.u_busy.high_q;
  repeat (40) @(posedge clk);
  require(u_dut.job_active === 1'b1, "the job ended before the carry");
  require(u_dut.u_regs.u_busy.high_q == held + 1, "BUSY did not carry while running");
  host.read_ok(RSY_DD_REG_BUSY_HI, high);
  require(low >= 32'hffff_ffff - 24 && high == held, $sformatf(
          "BUSY read 0x%08h_%08h across a carry, HI was 0x%08h at the LO read", high, low, held));
  host.read64(RSY_DD_REG_BUSY_LO, value);
  require(value[63:32] == held + 1 && value[31:0] < 32'h100, $sformatf(
          "BUSY reads 0x%016h after the carry", value));
  host.wait_completion(running);

  // the records against the presets are off by the preset values, so the host's own totals
  // are not compared here
  host.wait_all();
  require(job.status == RSY_DD_ST_OK && running.status == RSY_DD_ST_OK, "a job failed");
endtask

// 64-bit wrap from presets near all ones
task automatic test_counter_wrap();
  rsy_dd_job job;
  rsy_dd_desc_t desc;
  int unsigned rows[][];
  longint unsigned out_base = 64'hffff_ffff_ffff_ffff - DD_S;
  longint unsigned sat_base = 64'hffff_ffff_ffff_ffff;
  longint unsigned busy_base = 64'hffff_ffff_ffff_ffff - 64;
  longint unsigned ring_base = 64'hffff_ffff_ffff_ffff;
  longint unsigned wait_base = 64'hffff_ffff_ffff_ffff;
  longint unsigned beats_before;
  busy_memory();
  u_hbm.set_ready(80, 30, 30);
  start_engine(3);
  host.idle(10);

  // idle, so no event is on its way into a counter
  @(negedge clk);
  u_dut.u_regs.u_out_samples.high_q = out_base[63:32];
  u_dut.u_regs.u_out_samples.low_q = out_base[31:0];
  u_dut.u_regs.u_sat_samples.high_q = sat_base[63:32];
  u_dut.u_regs.u_sat_samples.low_q = sat_base[31:0];
  u_dut.u_regs.u_busy.high_q = busy_base[63:32];
  u_dut.u_regs.u_busy.low_q = busy_base[31:0];
  u_dut.u_regs.u_wait_ring.high_q = ring_base[63:32];
  u_dut.u_regs.u_wait_ring.low_q = ring_base[31:0];
  u_dut.u_regs.u_wait_out.high_q = wait_base[63:32];
  u_dut.u_regs.u_wait_out.low_q = wait_base[31:0];
  busy_base -= busy_count;
  ring_base -= wait_ring_count;
  wait_base -= wait_out_count;
  beats_before = monitor.out_w_beats;

  desc = shape(LOG2R + 1, 0, LOG2R, 4 * BEAT_SAMPLES, 0, 0);
  random_rows(1 << desc.c, desc.len, (65536 >> LOG2R) - 100, (65536 >> LOG2R) + 100, rows);
  job = place("wrap", desc, rows, no_entries);
  require(job.model.saturated() > 0, "the wrap job does not saturate");
  host.post_descriptor(job);
  host.wait_completion(job);
  host.idle(20);
  require(job.status == RSY_DD_ST_OK, "the wrap job failed");
  require(out_base + (monitor.out_w_beats - beats_before) * DD_S < out_base
          && sat_base + job.model.saturated() < sat_base && busy_base + busy_count < busy_base
          && ring_base + wait_ring_count < ring_base && wait_base + wait_out_count < wait_base,
          "a counter did not reach its wrap");
  expect_counter(RSY_DD_REG_OUT_SAMPLES_LO, out_base + (monitor.out_w_beats - beats_before) * DD_S,
                 "OUT_SAMPLES across the wrap");
  expect_counter(RSY_DD_REG_SAT_SAMPLES_LO, sat_base + job.model.saturated(),
                 "SAT_SAMPLES across the wrap");
  expect_counter(RSY_DD_REG_BUSY_LO, busy_base + busy_count, "BUSY across the wrap");
  expect_counter(RSY_DD_REG_WAIT_RING_LO, ring_base + wait_ring_count, "WAIT_RING across the wrap");
  expect_counter(RSY_DD_REG_WAIT_OUT_LO, wait_base + wait_out_count, "WAIT_OUT across the wrap");
endtask

// descriptor reads in ring order. The engine holds one descriptor besides the running job, so
// index n is read only after the record B of index n - 2.
bit fetch_watch = 0;
bit [15:0] fetch_index;
longint unsigned fetch_reads;
longint unsigned fetch_completions;
bit fetch_waiting = 0;

always @(posedge clk) begin
  if (in_reset || !fetch_watch) begin
    fetch_waiting = 0;
  end else begin
    if (axi_arvalid === 1'b1 && !fetch_waiting && axi_arid == RSY_DD_DESC_ID) begin
      automatic longint unsigned slot = host.desc_base
          + 64 * (fetch_index % (1 << host.desc_size_log2));
      if (axi_araddr != slot)
        fail($sformatf("descriptor read 0x%0h, index %0d is at 0x%0h", axi_araddr, fetch_index,
                       slot));
      if (fetch_reads > monitor.completions - fetch_completions + 1)
        fail($sformatf("descriptor of index %0d read with %0d records acknowledged since index %0d",
                       fetch_index, monitor.completions - fetch_completions,
                       fetch_index - fetch_reads));
      fetch_index++;
      fetch_reads++;
    end
    fetch_waiting = axi_arvalid === 1'b1 && axi_arready !== 1'b1;
  end
end

task automatic start_fetch_watch();
  fetch_index = host.tail;
  fetch_reads = 0;
  fetch_completions = monitor.completions;
  fetch_watch = 1;
endtask

// AXI request cycles
longint unsigned request_cycles = 0;

always @(posedge clk)
  if (!in_reset && (axi_arvalid === 1'b1 || axi_awvalid === 1'b1 || axi_wvalid === 1'b1))
    request_cycles++;

// ENABLE gating fetch and start
task automatic test_enable_gate();
  rsy_dd_job jobs[$];
  longint unsigned cleared;
  longint unsigned requests;
  busy_memory();
  host.setup_ring(3);
  start_fetch_watch();
  for (int n = 0; n < 6; n++)
  if (n % 2) jobs.push_back(table_job($sformatf("job %0d, table", n), LOG2R + 1, 2 * BEAT_SAMPLES));
  else jobs.push_back(random_job($sformatf("job %0d", n), shape(LOG2R + 1, 0, LOG2R,
                                                                 4 * BEAT_SAMPLES, 0, 2)));
  requests = request_cycles;
  post_all(jobs);
  host.idle(2000);
  require(request_cycles == requests, $sformatf("%0d cycles of AXI requests before ENABLE",
                                                request_cycles - requests));
  host.read_expect(RSY_DD_REG_STATUS, 1 << RSY_DD_STS_IDLE, "STATUS with jobs posted, no ENABLE");
  host.read_expect(RSY_DD_REG_DESC_HEAD, 0, "DESC_HEAD with jobs posted, no ENABLE");

  host.enable(1);
  while (!jobs[1].row_read_seen) @(posedge clk);
  host.enable(0);
  cleared = cycles;
  host.wait_completion(jobs[1]);
  host.idle(3000);
  require(!jobs[2].row_read_seen && !jobs[2].record_offered, "a job started with ENABLE clear");
  foreach (desc_offers[i])
  require(desc_offers[i] <= cleared + 2, $sformatf(
          "descriptor read offered %0d cycles after ENABLE was cleared", desc_offers[i] - cleared));
  wait_status(RSY_DD_STS_IDLE, 1, "ENABLE clear after a job");
  host.read_expect(RSY_DD_REG_DESC_HEAD, 2, "DESC_HEAD with ENABLE clear");
  host.read_expect(RSY_DD_REG_JOBS, 2, "JOBS with ENABLE clear");

  host.enable(1);
  finish_jobs();
  fetch_watch = 0;
endtask

// ring index wrap
function automatic rsy_dd_job wrap_job(longint unsigned count, bit valid, rsy_dd_desc_t plain);
  int unsigned rules[4] = '{3, 4, 6, 8};
  rsy_dd_desc_t desc;
  rsy_dd_job job;
  if (valid) return random_job($sformatf("valid at count %0d", count), shape(C_MIN, 1, 2,
                                                                             BEAT_SAMPLES, 0, 1));
  desc = break_rule(plain, rules[count%4], (rules[count%4] == 3) ? 0 : int'((count / 4) % 2));
  desc.tag = 32'(count);
  job = new($sformatf("invalid at count %0d", count), desc);
  return job;
endfunction

// valid jobs at the first count, at indices 0xffff, 0 and 2 after a full wrap, and at every
// valid_every-th count
task automatic run_ring_wrap(int unsigned ring_log2, longint unsigned total, bit full_wrap,
                             int unsigned valid_every = 0);
  rsy_dd_desc_t plain = shape(C_MIN, 0, 1, BEAT_SAMPLES, 0, 0);
  rsy_dd_job valid[$];
  longint unsigned posted = 0;
  longint unsigned invalid_count = 0;
  bit [15:0] last_head = 0;
  bit head_wrapped = 0;
  bit [31:0] value;
  u_hbm.set_latency(2, 8);
  u_hbm.set_r_stalls(0);
  u_hbm.set_ready(100, 100, 100);
  u_hbm.set_b_latency(2);
  host.poll_cycles = 0;
  watchdog_limit = cycles + 64 * total;
  host.setup_ring(ring_log2);
  host.enable(1);
  start_fetch_watch();
  plain.in_base = host.allocate(4096);
  plain.out_base = host.allocate(4096);
  while (posted < total || host.pending.size() > 0) begin
    while (posted < total && host.in_flight() < (1 << ring_log2)) begin
      bit wanted = posted == 0 || (full_wrap && (posted == 65535 || posted == 65536
          || posted == 65538)) || (valid_every != 0 && posted % valid_every == 0);
      rsy_dd_job job = wrap_job(posted, wanted, plain);
      if (job.model.rule == 0) valid.push_back(job);
      else invalid_count++;
      host.post_descriptor(job, 0);
      posted++;
    end
    if (host.rung_tail != host.tail) host.ring_doorbell();
    host.service();
    host.read_ok(RSY_DD_REG_DESC_HEAD, value);
    if (value[15:0] < last_head) head_wrapped = 1;
    last_head = value[15:0];
    // drop checked jobs to save memory
    if (host.completed.size() > 256) host.completed.delete();
  end
  host.final_checks();
  require(host.jobs == total, $sformatf("%0d of %0d jobs checked", host.jobs, total));
  foreach (valid[j])
  require(valid[j].checked && valid[j].status == RSY_DD_ST_OK, $sformatf(
          "%0s did not complete OK", valid[j].name));
  if (full_wrap) begin
    require(head_wrapped && host.head == 16'(total), $sformatf(
            "DESC_HEAD %0d after %0d jobs, passed 0xffff %0b", host.head, total, head_wrapped));
    host.read_expect(RSY_DD_REG_DESC_TAIL, 32'(16'(total)), "DESC_TAIL after the wrap");
  end
  fetch_watch = 0;
  $display("%0s: %0d jobs through a ring of %0d, %0d invalid, %0d valid, in %0d cycles", test_name,
           total, 1 << ring_log2, invalid_count, valid.size(), cycles);
endtask

// STATUS against the testbench's view, judged over the read's own cycles and the two before
bit [15:0] busy_recent = 0;
bit [15:0] may_busy_recent = 0;
bit [15:0] idle_recent = 0;
bit [15:0] may_idle_recent = 0;

// a descriptor is validated within the specification's 8 cycles of its last beat
int unsigned validating;
always @(posedge clk) begin
  if (u_dut.axi_rvalid === 1'b1 && u_dut.axi_rready === 1'b1 && u_dut.axi_rid === RSY_DD_DESC_ID
      && u_dut.axi_rlast === 1'b1)
    validating <= 8;
  else if (validating != 0) validating <= validating - 1;
end

always @(posedge clk) begin
  automatic bit busy = u_dut.job_active === 1'b1 || u_hbm.reads.size() > 0
      || u_hbm.write_outstanding > 0;
  automatic bit may_busy = busy || validating != 0;
  busy_recent <= {busy_recent[14:0], busy};
  may_busy_recent <= {may_busy_recent[14:0], may_busy};
  idle_recent <= {idle_recent[14:0], !may_busy && u_dut.regs_enable !== 1'b1};
  may_idle_recent <= {may_idle_recent[14:0], !busy && u_dut.regs_enable !== 1'b1};
end

int unsigned status_polls[4];

task automatic poll_status();
  bit [31:0] status;
  longint unsigned first = cycles;
  int unsigned span;
  bit [15:0] window;
  host.read_ok(RSY_DD_REG_STATUS, status);
  @(posedge clk);
  #1;
  span = cycles - first + 2;
  window = (span >= 16) ? 16'hffff : (16'd1 << span) - 1;
  if (status[RSY_DD_STS_BUSY] && (may_busy_recent & window) == 0)
    fail($sformatf("STATUS 0x%02h busy with no job running and nothing open in cycles %0d to %0d",
                   status, first - 2, cycles - 1));
  if (!status[RSY_DD_STS_BUSY] && (~busy_recent & window) == 0)
    fail($sformatf("STATUS 0x%02h not busy while a job ran or a transfer was open", status));
  if (status[RSY_DD_STS_IDLE] && (may_idle_recent & window) == 0)
    fail($sformatf("STATUS 0x%02h idle with ENABLE set or BUSY", status));
  if (!status[RSY_DD_STS_IDLE] && (~idle_recent & window) == 0)
    fail($sformatf("STATUS 0x%02h not idle with ENABLE and BUSY clear", status));
  status_polls[{status[RSY_DD_STS_BUSY], u_dut.job_active === 1'b1}]++;
endtask

// slots overwritten once their jobs run
task automatic scribble_slots(ref bit done);
  bit scribbled[rsy_dd_job];
  while (!done) begin
    @(posedge clk);
    if (monitor.order.size() > 0 && monitor.order[0].row_read_seen
        && !monitor.order[0].record_offered && !scribbled.exists(monitor.order[0])) begin
      rsy_dd_job job = monitor.order[0];
      for (int w = 0; w < 12; w++) host.memory.write32(job.slot + 4 * w, rnd.next());
      scribbled[job] = 1;
    end
  end
  $display("%0s: %0d descriptor slots overwritten while their jobs ran", test_name,
           scribbled.size());
endtask

task automatic test_status_busy();
  rsy_dd_job jobs[$];
  bit done = 0;
  busy_memory();
  host.setup_ring(4);
  for (int n = 0; n < 12; n++) jobs.push_back(mixed_job($sformatf("job %0d", n)));
  fork
    while (!done) poll_status();
    scribble_slots(done);
    begin
      host.idle(50);
      post_all(jobs);
      host.idle(50);
      host.enable(1);
      host.wait_all();

      // abort with a table read open
      jobs.delete();
      jobs.push_back(random_job("lead", shape(LOG2R + 2, 0, LOG2R, 8 * BEAT_SAMPLES, 0, 2)));
      jobs.push_back(table_job("held", LOG2R + 1, 2 * BEAT_SAMPLES));
      jobs[0].allowed_status = (1 << RSY_DD_ST_OK) | (1 << RSY_DD_ST_ABORTED);
      post_all(jobs, 1);
      while (!jobs[1].table_read_seen && !jobs[0].record_offered) @(posedge clk);
      host.write_ok(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ABORT);
      wait_status(RSY_DD_STS_ABORT_DONE, 1, "abort");
      jobs[1].table_reads.delete();
      host.enable(1);
      host.wait_all();
      host.idle(100);
      host.enable(0);
      host.idle(100);
      done = 1;
    end
  join

  // read between descriptor and job start
  host.enable(1);
  for (int n = 0; n < 3; n++) begin
    rsy_dd_job job = random_job($sformatf("validated %0d", n), shape(C_MIN, 0, 1, BEAT_SAMPLES, 0,
                                                                     0));
    host.post_descriptor(job);
    while (!job.desc_returned) @(posedge clk);
    repeat (2) @(posedge clk);
    poll_status();
    host.wait_completion(job);
  end
  finish_jobs();
  $display("%0s: STATUS polls: %0d busy with a job, %0d busy without, %0d idle", test_name,
           status_polls[3], status_polls[2], status_polls[0]);
  require(status_polls[3] > 0 && status_polls[2] > 0 && status_polls[0] > 0,
          "a kind of STATUS poll was never seen");
endtask

task automatic run_reg_tests(input string name, output bit handled);
  handled = 1;
  case (name)
    "register_map": test_register_map();
    "ring_busy": test_ring_busy();
    "irq_clear": test_irq_clear();
    "counters": test_counters();
    "counter_carry": test_counter_carry();
    "counter_wrap": test_counter_wrap();
    "enable_gate": test_enable_gate();
    "status_busy": test_status_busy();
    "tail_wrap": run_ring_wrap(plusarg_int("RING_LOG2", 2), 65539, 1);
    default: handled = 0;
  endcase
endtask

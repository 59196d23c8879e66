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
  while (!running.row_read_seen) @(posedge clk);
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
  while (!jobs[0].row_read_seen) @(posedge clk);
  host.post_descriptor(jobs[1]);
  host.post_descriptor(jobs[2]);
  finish_jobs();
endtask

// Interrupt bits against their events. An event sets its IRQ_STATUS bit at the end of its cycle,
// so with the bit enabled the line first shows it in the next cycle.

int unsigned event_round = 0;
longint unsigned irq_rises[$];
bit irq_before = 0;

always @(posedge clk) begin
  if (in_reset) begin
    irq_before = 0;
  end else begin
    if (irq === 1'b1 && !irq_before) irq_rises.push_back(cycles);
    irq_before = irq === 1'b1;
  end
end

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
  irq_rises.delete();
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
  done_at = (irq_rises.size() > 0) ? irq_rises[0] - 1 - base : 0;
  error_at = done_at;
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
    if (u_dut.job_active === 1'b1 && u_dut.out_done !== 1'b1) busy_count++;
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
  while (!running.row_read_seen) @(posedge clk);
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
bit [15:0] held_only_recent = 0;

// a descriptor is validated within the specification's 8 cycles of its last beat
int unsigned validating;
always @(posedge clk) begin
  if (axi_rvalid === 1'b1 && axi_rready === 1'b1 && axi_rid === RSY_DD_DESC_ID
      && axi_rlast === 1'b1)
    validating <= 8;
  else if (validating != 0) validating <= validating - 1;
end

// a held valid descriptor with Table set, from the cycle after its descriptor's last beat to
// the last beat of its first table burst, or to an abort. A descriptor read whose last beat
// comes at or after the ABORT write's PREADY cycle P, and whose AR was first offered by P + 2,
// is dropped and not held.
bit table_held = 0;
bit held_abort_seen = 0;
bit held_desc_error = 0;
bit held_offer_waiting = 0;
longint unsigned held_abort_at;
longint unsigned held_desc_offer;
longint unsigned held_desc_address;
longint unsigned held_table_base;
longint unsigned held_table_ars[$];

always @(posedge clk) begin
  automatic bit held = table_held;
  if (in_reset) begin
    held = 0;
    held_abort_seen = 0;
    held_desc_error = 0;
    held_offer_waiting = 0;
    held_table_ars.delete();
  end else begin
    if (host_if.psel === 1'b1 && host_if.penable === 1'b1 && host_if.pready === 1'b1
        && host_if.pwrite === 1'b1 && host_if.paddr[15:2] == RSY_DD_REG_CTRL[15:2]
        && host_if.pwdata[RSY_DD_CTRL_ABORT]) begin
      held_abort_seen = 1;
      held_abort_at = cycles;
      held = 0;
    end
    if (axi_arvalid === 1'b1 && !held_offer_waiting && axi_arid == RSY_DD_DESC_ID)
      held_desc_offer = cycles;
    held_offer_waiting = axi_arvalid === 1'b1 && axi_arready !== 1'b1;
    if (axi_arvalid === 1'b1 && axi_arready === 1'b1) begin
      if (axi_arid == RSY_DD_DESC_ID) held_desc_address = axi_araddr;
      if (axi_arid == RSY_DD_TABLE_ID) held_table_ars.push_back(axi_araddr);
    end
    if (axi_rvalid === 1'b1 && axi_rready === 1'b1 && axi_rid == RSY_DD_DESC_ID) begin
      if (axi_rresp != RSY_DD_RESP_OKAY) held_desc_error = 1;
      if (axi_rlast === 1'b1) begin
        if (!held_desc_error && !(held_abort_seen && held_desc_offer <= held_abort_at + 2))
          foreach (monitor.order[i])
          if (monitor.order[i].slot == held_desc_address) begin
            if (monitor.order[i].desc.use_table && monitor.order[i].model.rule == 0) begin
              held = 1;
              held_table_base = monitor.order[i].desc.table_base;
            end
            break;
          end
        held_desc_error = 0;
      end
    end
    if (axi_rvalid === 1'b1 && axi_rready === 1'b1 && axi_rid == RSY_DD_TABLE_ID
        && axi_rlast === 1'b1 && held_table_ars.size() > 0)
      if (held_table_ars.pop_front() == held_table_base) held = 0;
  end
  table_held <= held;
end

always @(posedge clk) begin
  automatic bit open = u_dut.job_active === 1'b1 || u_hbm.reads.size() > 0
      || u_hbm.write_outstanding > 0;
  automatic bit busy = open || table_held;
  automatic bit may_busy = busy || validating != 0;
  held_only_recent <= {held_only_recent[14:0], table_held && !open};
  busy_recent <= {busy_recent[14:0], busy};
  may_busy_recent <= {may_busy_recent[14:0], may_busy};
  idle_recent <= {idle_recent[14:0], !may_busy && u_dut.regs_enable !== 1'b1};
  may_idle_recent <= {may_idle_recent[14:0], !busy && u_dut.regs_enable !== 1'b1};
end

int unsigned status_polls[4];
int unsigned held_polls = 0;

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
  if ((held_only_recent & window) == window) held_polls++;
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

  // a held table descriptor alone: ENABLE cleared once its read is accepted, then the first
  // table AR kept waiting
  begin
    rsy_dd_job job = table_job("held with its table AR waiting", LOG2R + 1, 2 * BEAT_SAMPLES);
    longint unsigned reads = monitor.descriptor_reads;
    host.enable(1);
    host.post_descriptor(job);
    while (monitor.descriptor_reads == reads) @(posedge clk);
    u_hbm.set_ready(0, 70, 70);
    host.enable(0);
    while (!job.desc_returned) @(posedge clk);
    host.idle(40);
    repeat (4) poll_status();
    require(!job.table_read_seen, "the first table burst was read with AR ready low");
    busy_memory();
    while (!job.table_read_seen) @(posedge clk);
    host.idle(300);
    repeat (2) poll_status();
    require(job.row_bursts == 0, "the held table job started with ENABLE clear");
    host.enable(1);
    host.wait_completion(job);
  end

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
  $display("%0s: STATUS polls: %0d busy with a job, %0d busy without, %0d idle, %0d with only a held table descriptor",
           test_name, status_polls[3], status_polls[2], status_polls[0], held_polls);
  require(status_polls[3] > 0 && status_polls[2] > 0 && status_polls[0] > 0,
          "a kind of STATUS poll was never seen");
  require(held_polls >= 4, $sformatf("%0d STATUS polls with only a held table descriptor open",
                                     held_polls));
endtask

// the register map written out by hand, apart from the design's include files

typedef struct {
  bit [15:0] address;
  string name;
  bit [31:0] reset;
} spec_register_t;

function automatic bit [31:0] spec_id();
  return (build_name == "large") ? 32'h5253_444c : 32'h5253_4453;
endfunction

function automatic bit [31:0] spec_config();
  if (build_name == "large") return 32'd16 | (32'd12 << 8) | (32'd24 << 16) | (32'd64 << 24);
  return 32'd8 | (32'd10 << 8) | (32'd22 << 16) | (32'd32 << 24);
endfunction

function automatic void spec_map(ref spec_register_t map[$]);
  map.delete();
  map.push_back('{16'h000, "ID", spec_id()});
  map.push_back('{16'h004, "CONFIG", spec_config()});
  map.push_back('{16'h008, "CTRL", 0});
  map.push_back('{16'h00c, "STATUS", 32'h2});
  map.push_back('{16'h010, "IRQ_STATUS", 0});
  map.push_back('{16'h014, "IRQ_ENABLE", 0});
  map.push_back('{16'h018, "DESC_BASE_LO", 0});
  map.push_back('{16'h01c, "DESC_BASE_HI", 0});
  map.push_back('{16'h020, "DESC_SIZE", 1});
  map.push_back('{16'h024, "DESC_TAIL", 0});
  map.push_back('{16'h028, "DESC_HEAD", 0});
  map.push_back('{16'h040, "JOBS", 0});
  map.push_back('{16'h044, "READ_ERRORS", 0});
  map.push_back('{16'h048, "WRITE_ERRORS", 0});
  map.push_back('{16'h050, "OUT_SAMPLES_LO", 0});
  map.push_back('{16'h054, "OUT_SAMPLES_HI", 0});
  map.push_back('{16'h058, "SAT_SAMPLES_LO", 0});
  map.push_back('{16'h05c, "SAT_SAMPLES_HI", 0});
  map.push_back('{16'h060, "BUSY_LO", 0});
  map.push_back('{16'h064, "BUSY_HI", 0});
  map.push_back('{16'h068, "WAIT_RING_LO", 0});
  map.push_back('{16'h06c, "WAIT_RING_HI", 0});
  map.push_back('{16'h070, "WAIT_OUT_LO", 0});
  map.push_back('{16'h074, "WAIT_OUT_HI", 0});
endfunction

task automatic expect_status_literal(bit [31:0] expected, string what);
  expect_access(0, 16'h00c, 0, 0, expected, what);
endtask

task automatic test_register_spec_map();
  spec_register_t map[$];
  register_t listed[$];
  bit mapped[bit [15:0]];
  rsy_dd_job job;
  rsy_dd_desc_t desc;
  longint unsigned ring;
  int unsigned holes = 0;
  spec_map(map);
  register_map(listed);

  // the testbench's constants against the specification
  require(map.size() == listed.size(), $sformatf("%0d registers in the testbench's map, %0d specified",
                                                 listed.size(), map.size()));
  foreach (map[i]) begin
    mapped[map[i].address] = 1;
    if (i < listed.size())
      require(listed[i].name == map[i].name && listed[i].address == map[i].address
              && listed[i].reset == map[i].reset, $sformatf(
              "testbench register %0s at 0x%03h reset 0x%08h, specified %0s at 0x%03h reset 0x%08h",
              listed[i].name, listed[i].address, listed[i].reset, map[i].name, map[i].address,
              map[i].reset));
  end
  require(RSY_DD_CTRL_ENABLE == 0 && RSY_DD_CTRL_ABORT == 1, "CTRL bit constants");
  require(RSY_DD_STS_BUSY == 0 && RSY_DD_STS_IDLE == 1 && RSY_DD_STS_ABORT_DONE == 2
          && RSY_DD_STS_HALT_DESC == 3 && RSY_DD_STS_HALT_COMPLETION == 4, "STATUS bit constants");
  require(RSY_DD_IRQ_DONE == 0 && RSY_DD_IRQ_JOB_ERROR == 1 && RSY_DD_IRQ_HALT == 2
          && RSY_DD_IRQ_ABORT_DONE == 3, "IRQ bit constants");

  // reset values at the specified offsets
  foreach (map[i]) expect_access(0, map[i].address, 0, 0, map[i].reset, {"reset, ", map[i].name});

  // every other word of the first 256 bytes, and one word of every page above
  for (int unsigned address = 0; address < 256; address += 4)
  if (!mapped.exists(16'(address))) begin
    expect_access(0, 16'(address), 0, 1, 0, "unmapped word");
    expect_access(1, 16'(address), 32'hffff_ffff, 1, 0, "unmapped word");
    holes++;
  end
  for (int unsigned page = 1; page < 256; page++) begin
    bit [15:0] address = 16'((page << 8) | (rnd.range(0, 63) << 2));
    expect_access(0, address, 0, 1, 0, "unmapped page");
    expect_access(1, address, 32'hffff_ffff, 1, 0, "unmapped page");
  end
  foreach (map[i]) expect_access(0, map[i].address, 0, 0, map[i].reset, {"after unmapped writes, ",
                                                                         map[i].name});

  // CTRL, STATUS and interrupt bits by their specified positions
  host.write_ok(16'h008, 32'h1);
  expect_status_literal(32'h0, "STATUS with ENABLE set");
  host.write_ok(16'h008, 32'h2);
  host.idle(20);
  expect_access(0, 16'h008, 0, 0, 32'h0, "CTRL after ABORT");
  expect_status_literal(32'h6, "STATUS after an idle abort");
  expect_access(0, 16'h010, 0, 0, 32'h8, "IRQ_STATUS after an idle abort");
  host.write_ok(16'h014, 32'h7);
  @(posedge clk);
  require(irq === 1'b0, "irq high with ABORT_DONE pending and bit 3 disabled");
  host.write_ok(16'h014, 32'h8);
  @(posedge clk);
  require(irq === 1'b1, "irq low with ABORT_DONE pending and bit 3 enabled");
  host.write_ok(16'h010, 32'h8);
  @(posedge clk);
  require(irq === 1'b0, "irq high after ABORT_DONE was cleared");
  host.write_ok(16'h014, 32'h0);

  // ring at the specified offsets, an invalid job for DONE and JOB_ERROR
  busy_memory();
  ring = host.allocate(64 << 3);
  host.write_ok(16'h018, ring[31:0]);
  host.write_ok(16'h01c, 32'(ring[39:32]));
  host.write_ok(16'h020, 3);
  host.desc_base = ring;
  host.desc_size_log2 = 3;
  host.write_ok(16'h008, 32'h1);
  desc = shape(C_MIN, 0, 1, BEAT_SAMPLES, 0, 0);
  desc.shift = 16;
  desc.in_base = host.allocate(4096);
  desc.out_base = host.allocate(4096);
  job = new("invalid", desc);
  host.post_descriptor(job);
  host.wait_completion(job);
  expect_access(0, 16'h010, 0, 0, 32'h3, "IRQ_STATUS after an invalid job");
  expect_access(0, 16'h028, 0, 0, 32'h1, "DESC_HEAD after one job");
  expect_access(0, 16'h024, 0, 0, 32'h1, "DESC_TAIL after one job");
  expect_access(0, 16'h040, 0, 0, 32'h1, "JOBS after one job");
  host.write_ok(16'h010, 32'h3);

  // a descriptor read error for HALT_DESC and HALT
  job = random_job("descriptor read fails", shape(C_MIN, 0, 1, BEAT_SAMPLES, 0, 0));
  u_hbm.inject_read_error(1, RSY_DD_RESP_SLVERR, -1, RSY_DD_DESC_ID, RSY_DD_DESC_ID,
                          ring + 64, ring + 128);
  host.post_descriptor(job);
  wait_status(RSY_DD_STS_HALT_DESC, 1, "descriptor read error");
  expect_status_literal(32'h8, "STATUS after a descriptor read error");
  expect_access(0, 16'h010, 0, 0, 32'h4, "IRQ_STATUS after a descriptor read error");
  host.write_ok(16'h010, 32'h4);
  host.write_ok(16'h008, 32'h0);
  wait_status(RSY_DD_STS_IDLE, 1, "ENABLE cleared on a halted ring");
  forget_pending();
  host.setup_ring(3, ring);
  expect_status_literal(32'h2, "STATUS after the ring registers");

  // an error B on a completion record for HALT_COMPLETION
  job = random_job("record B fails", shape(C_MIN, 0, 1, BEAT_SAMPLES, 0, 0));
  host.post_descriptor(job, 0);
  u_hbm.inject_write_error(1, RSY_DD_RESP_DECERR, job.slot, job.slot + 64);
  host.ring_doorbell();
  host.write_ok(16'h008, 32'h1);
  wait_status(RSY_DD_STS_HALT_COMPLETION, 1, "completion B error");
  expect_status_literal(32'h10, "STATUS after a completion B error");
  host.write_ok(16'h008, 32'h0);
  wait_status(RSY_DD_STS_IDLE, 1, "ENABLE cleared on a halted ring");
  forget_pending();
  host.setup_ring(3, ring);
  require(u_hbm.injected_errors == 2, $sformatf("%0d of 2 errors injected", u_hbm.injected_errors));

  // one clean job on the restarted ring
  host.enable(1);
  job = random_job("after the halts", shape(LOG2R + 1, 0, LOG2R, 2 * BEAT_SAMPLES, 0, 1));
  host.post_descriptor(job);
  host.wait_completion(job);
  require(job.status == RSY_DD_ST_OK, "the job after the halts failed");
  $display("%0s: %0d registers and %0d unmapped words of the first 256 bytes", test_name, map.size(),
           holes);
endtask

// reset with the registers away from their reset values

function automatic bit ports_quiet();
  return axi_arvalid === 1'b0 && axi_awvalid === 1'b0 && axi_wvalid === 1'b0
      && axi_rready === 1'b0 && axi_bready === 1'b0 && irq === 1'b0 && host_if.pready === 1'b0;
endfunction

// rst_n falls at a random point of a cycle and the ports must go quiet at once. The first access
// starts in the first cycle after the synchronized release.
task automatic reset_and_probe(int unsigned hold, bit write_first, int unsigned round);
  register_t map[$];
  bit [31:0] value;
  bit slverr;
  @(posedge clk);
  #(rnd.range(1, 2 * CLOCK_HALF - 2));
  rst_n = 0;
  #1;
  require(ports_quiet(), "a port is not quiet as rst_n falls");
  repeat (hold) begin
    @(posedge clk);
    #1;
    require(ports_quiet(), "a port is not quiet in reset");
  end
  @(negedge clk);
  rst_n = 1;
  monitor = new();
  monitor.verbose = host.verbose;
  host = new(host_if, monitor, seed + round);
  host.verbose = monitor.verbose;
  host.next_address += longint'(round) * SPARE_SPAN;
  @(posedge clk);
  #1;
  require(ports_quiet(), "a port is not quiet after the first edge of the release");
  @(posedge clk);
  register_map(map);
  if (write_first) begin
    host.apb_write(RSY_DD_REG_IRQ_ENABLE, 32'h5, slverr);
    require(!slverr, "the first write after the reset returned PSLVERR");
    foreach (map[i]) if (map[i].address == RSY_DD_REG_IRQ_ENABLE) map[i].reset = 32'h5;
  end else begin
    host.apb_read(RSY_DD_REG_DESC_SIZE, value, slverr);
    require(!slverr && value == RSY_DD_DESC_SIZE_RESET, $sformatf(
            "the first read after the reset: DESC_SIZE 0x%08h, PSLVERR %0b", value, slverr));
  end
  expect_registers(map, $sformatf("after reset %0d", round));
  require(irq === 1'b0, "irq high after the reset");
  host.write_ok(RSY_DD_REG_IRQ_ENABLE, 0);
endtask

// registers that must differ from their reset values for the reset to show anything
task automatic require_away_from_reset(string what);
  bit [31:0] value;
  longint unsigned wide;
  host.read_ok(RSY_DD_REG_JOBS, value);
  require(value != 0, {what, ": JOBS is 0"});
  host.read_ok(RSY_DD_REG_DESC_SIZE, value);
  require(value != 1, {what, ": DESC_SIZE is 1"});
  host.read_ok(RSY_DD_REG_DESC_BASE_LO, value);
  require(value != 0, {what, ": DESC_BASE_LO is 0"});
  host.read_ok(RSY_DD_REG_DESC_BASE_HI, value);
  require(value != 0, {what, ": DESC_BASE_HI is 0"});
  host.read_ok(RSY_DD_REG_DESC_TAIL, value);
  require(value != 0, {what, ": DESC_TAIL is 0"});
  host.read_ok(RSY_DD_REG_IRQ_ENABLE, value);
  require(value != 0, {what, ": IRQ_ENABLE is 0"});
  host.read64(RSY_DD_REG_OUT_SAMPLES_LO, wide);
  require(wide != 0, {what, ": OUT_SAMPLES is 0"});
  host.read64(RSY_DD_REG_BUSY_LO, wide);
  require(wide != 0, {what, ": BUSY is 0"});
endtask

task automatic test_reset_registers();
  rsy_dd_job jobs[$];
  rsy_dd_job failure;
  int unsigned rows[][];
  rsy_dd_desc_t desc;
  bit [31:0] value;

  // round 0: idle, with counters, errors, ABORT_DONE and a posted tail. The ring is placed off a
  // 4 GB boundary so that DESC_BASE_LO is not 0.
  busy_memory();
  void'(host.allocate(4096));
  start_engine(3, 1);
  desc = shape(LOG2R + 1, 0, LOG2R, 2 * BEAT_SAMPLES, 0, 0);
  random_rows(1 << desc.c, desc.len, (65536 >> LOG2R) - 100, (65536 >> LOG2R) + 100, rows);
  jobs.push_back(place("saturating", desc, rows, no_entries));
  failure = random_job("read error", shape(LOG2R + 2, 0, LOG2R, 2 * BEAT_SAMPLES, 0, LOG2R));
  failure.allowed_status = 1 << RSY_DD_ST_READ_ERROR;
  u_hbm.inject_read_error(rnd.range(2, 10), SLVERR, -1, 0, RSY_DD_RD_TAGS - 1,
                          failure.desc.in_base, failure.desc.in_base + input_bytes(failure.desc));
  jobs.push_back(failure);
  failure = random_job("write error", shape(LOG2R + 2, 0, LOG2R, 2 * BEAT_SAMPLES, 1, 0));
  failure.allowed_status = 1 << RSY_DD_ST_WRITE_ERROR;
  u_hbm.inject_write_error(rnd.range(2, 8), DECERR, failure.desc.out_base,
                           failure.desc.out_base + output_bytes(failure.desc));
  jobs.push_back(failure);
  jobs.push_back(mixed_job("mixed"));
  post_all(jobs);
  finish_jobs();
  host.write_ok(RSY_DD_REG_IRQ_ENABLE, 32'hf);
  host.write_ok(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ABORT);
  wait_status(RSY_DD_STS_ABORT_DONE, 1, "idle abort");
  host.write_ok(RSY_DD_REG_DESC_TAIL, 32'h1234);
  require_away_from_reset("before the idle reset");
  host.read_ok(RSY_DD_REG_READ_ERRORS, value);
  require(value == 1, "no read error counted before the reset");
  host.read_ok(RSY_DD_REG_WRITE_ERRORS, value);
  require(value == 1, "no write error counted before the reset");
  host.idle(4);
  require(irq === 1'b1, "irq low before the idle reset");
  reset_and_probe(rnd.range(2, 12), 1, 1);

  // the engine runs exactly after it
  busy_memory();
  void'(host.allocate(4096));
  start_engine(3);
  jobs.delete();
  for (int n = 0; n < 3; n++) jobs.push_back(mixed_job($sformatf("after the idle reset %0d", n)));
  post_all(jobs);
  host.wait_all();
  host.final_checks();

  // round 1: reads and writes open, ring and interrupt registers set
  host.write_ok(RSY_DD_REG_IRQ_ENABLE, 32'h3);
  jobs.delete();
  for (int n = 0; n < 8; n++) jobs.push_back(mixed_job($sformatf("cut by the reset %0d", n)));
  post_all(jobs);
  require_away_from_reset("before the reset in traffic");
  for (int unsigned waited = 0; waited < 20000; waited++) begin
    if (u_hbm.reads.size() > 0 && u_hbm.write_outstanding > 0) break;
    @(posedge clk);
  end
  require(u_hbm.reads.size() > 0 && u_hbm.write_outstanding > 0,
          "no point with reads and writes open");
  reset_and_probe(rnd.range(2, 12), 0, 2);

  busy_memory();
  start_engine(3);
  jobs.delete();
  for (int n = 0; n < 3; n++) jobs.push_back(mixed_job($sformatf("after the reset in traffic %0d",
                                                                   n)));
  post_all(jobs);
  finish_jobs();
endtask

// every register at its reset value from a random start state
bit random_map_seen = 0;

initial begin
  string name;
  if ($value$plusargs("TEST=%s", name) && name == "random_start_map") begin
    #1;
    random_map_seen = random_ports_seen();
  end
end

task automatic test_random_start_map();
  register_t map[$];
  rsy_dd_job jobs[$];
  require($test$plusargs("RANDOM_INIT"), "random_start_map runs only from a random start state");
  require(random_map_seen, "no register of the engine held a random start value");
  register_map(map);
  expect_registers(map, "random start");
  busy_memory();
  start_engine(3);
  for (int n = 0; n < 3; n++) jobs.push_back(mixed_job($sformatf("job %0d", n)));
  post_all(jobs);
  finish_jobs();
endtask

// halts: nothing fetched or started while halted, the interrupt line, refused ring writes, and
// each ring register alone clearing the halt

longint unsigned halt_events[$];
longint unsigned abort_done_events[$];

always @(posedge clk) begin
  if (!in_reset) begin
    if (u_dut.job_ev_halt === 1'b1) halt_events.push_back(cycles);
    if (u_dut.job_ev_abort_done === 1'b1) abort_done_events.push_back(cycles);
  end
end

// descriptor reads that returned an error response, by the cycle of their last beat
longint unsigned desc_error_returns[$];
bit desc_error_open = 0;

always @(posedge clk) begin
  if (in_reset) begin
    desc_error_open = 0;
  end else if (axi_rvalid === 1'b1 && axi_rready === 1'b1 && axi_rid == RSY_DD_DESC_ID) begin
    if (axi_rresp != RSY_DD_RESP_OKAY) desc_error_open = 1;
    if (axi_rlast === 1'b1) begin
      if (desc_error_open) desc_error_returns.push_back(cycles);
      desc_error_open = 0;
    end
  end
end

// kind 0: SLVERR on every beat of the descriptor read after a running job, kind 1: DECERR on its
// last beat only, kind 2: SLVERR on that job's completion B
task automatic halt_and_clear(int unsigned kind, bit [15:0] ring_register, string register_name);
  rsy_dd_job lead;
  rsy_dd_job behind[$];
  rsy_dd_job again;
  bit [31:0] status;
  bit [31:0] head;
  bit [31:0] tail;
  bit [31:0] value;
  bit [15:0] first = host.tail;
  int unsigned halt_bit = (kind == 2) ? RSY_DD_STS_HALT_COMPLETION : RSY_DD_STS_HALT_DESC;
  int unsigned other_bit = (kind == 2) ? RSY_DD_STS_HALT_DESC : RSY_DD_STS_HALT_COMPLETION;
  longint unsigned halted_at;
  longint unsigned start = cycles;
  string what = $sformatf("halt %0d cleared by %0s", kind, register_name);

  host.write_ok(RSY_DD_REG_IRQ_STATUS, 32'hf);
  host.write_ok(RSY_DD_REG_IRQ_ENABLE, 1 << RSY_DD_IRQ_HALT);
  desc_error_returns.delete();
  lead = random_job({what, ", lead"}, shape(LOG2R + 2, 0, LOG2R, 4 * BEAT_SAMPLES, 0, 2));
  for (int n = 0; n < 3; n++)
    behind.push_back(random_job($sformatf("%0s, behind %0d", what, n), shape(LOG2R + 1, 1, 2,
                                                                         2 * BEAT_SAMPLES, n % 2, 1)));
  host.post_descriptor(lead, 0);
  foreach (behind[n]) host.post_descriptor(behind[n], 0);
  if (kind == 2) u_hbm.inject_write_error(1, SLVERR, lead.slot, lead.slot + 64);
  else u_hbm.inject_read_error(1, kind ? DECERR : SLVERR, kind ? RSY_DD_DESC_BYTES / DD_BEAT - 1 : -1,
                               RSY_DD_DESC_ID, RSY_DD_DESC_ID, behind[0].slot, behind[0].slot + 64);
  host.ring_doorbell();

  // the halt counts from the completion B at the port, or from the descriptor read's error beat
  if (kind == 2) begin
    while (!lead.record_done && cycles - start < 40000) @(posedge clk);
    require(lead.record_done, {what, ": no completion B"});
    halted_at = lead.record_done ? lead.record_b : cycles;
  end else begin
    while (desc_error_returns.size() == 0 && cycles - start < 40000) @(posedge clk);
    require(desc_error_returns.size() > 0, {what, ": no descriptor read error returned"});
    halted_at = (desc_error_returns.size() > 0) ? desc_error_returns[0] : cycles;
  end
  if (kind == 2) begin
    // the record never lands, so it is not read back
    while (!lead.record_done && cycles - start < 40000) @(posedge clk);
    require(lead.record_done && lead.record_resp == SLVERR, {what, ": no error B on the record"});
    host.check_memory(lead);
    void'(host.pending.pop_front());
    host.head++;
    host.jobs++;
    host.out_samples += lead.out_beats * DD_S;
    host.sat_samples += lead.model.saturated();
  end else begin
    host.wait_completion(lead);
    require(lead.status == RSY_DD_ST_OK, {what, ": the running job did not complete"});
  end

  // halted: no descriptor read, no start, the line high
  host.idle(1500);
  foreach (desc_offers[i])
  require(desc_offers[i] <= halted_at + 2, $sformatf(
          "%0s: descriptor read offered %0d cycles after the halting response", what,
          desc_offers[i] - halted_at));
  no_start_between(halted_at, cycles, $sformatf("%0s: job started after the halt", what));
  foreach (behind[n])
  require(behind[n].row_bursts == 0 && !behind[n].record_offered, $sformatf(
          "%0s: %0s ran on a halted ring", what, behind[n].name));
  require(irq === 1'b1, {what, ": irq low with HALT pending and enabled"});
  host.read_ok(RSY_DD_REG_STATUS, status);
  require(status[halt_bit] && !status[other_bit] && !status[RSY_DD_STS_IDLE], $sformatf(
          "%0s: STATUS 0x%02h", what, status));
  host.read_ok(RSY_DD_REG_DESC_HEAD, head);
  host.read_ok(RSY_DD_REG_DESC_TAIL, tail);
  require(head == 32'(16'(first + 1)), $sformatf("%0s: DESC_HEAD %0d, expected %0d", what, head,
                                                 16'(first + 1)));

  // refused while ENABLE is set, and DESC_TAIL leaves the halt alone
  host.read_ok(ring_register, value);
  expect_access(1, ring_register, value, 1, 0, {what, ", ENABLE set"});
  host.write_ok(RSY_DD_REG_DESC_TAIL, tail);
  host.read_expect(RSY_DD_REG_STATUS, status, {what, ", refused write and tail"});
  host.read_expect(RSY_DD_REG_DESC_HEAD, head, {what, ", refused write"});
  host.read_expect(RSY_DD_REG_DESC_TAIL, tail, {what, ", refused write"});

  // ENABLE clear and idle, still halted until the one register is written
  host.enable(0);
  wait_status(RSY_DD_STS_IDLE, 1, what);
  host.read_ok(RSY_DD_REG_STATUS, status);
  require(status[halt_bit], $sformatf("%0s: STATUS 0x%02h lost the halt when ENABLE cleared", what,
                                      status));
  host.write_ok(ring_register, value);
  host.read_expect(RSY_DD_REG_STATUS, 1 << RSY_DD_STS_IDLE, {what, ", after the ring write"});
  host.read_expect(RSY_DD_REG_DESC_HEAD, 0, {what, ", after the ring write"});
  host.read_expect(RSY_DD_REG_DESC_TAIL, 0, {what, ", after the ring write"});
  host.read_ok(RSY_DD_REG_IRQ_STATUS, value);
  require(value[RSY_DD_IRQ_HALT], $sformatf("%0s: IRQ_STATUS 0x%0h lost HALT without a clear",
                                            what, value));
  host.write_ok(RSY_DD_REG_IRQ_STATUS, 1 << RSY_DD_IRQ_HALT);
  @(posedge clk);
  require(irq === 1'b0, {what, ": irq high after HALT was cleared"});

  // posted again from index 0
  forget_pending();
  host.tail = 0;
  host.head = 0;
  host.rung_tail = 0;
  host.enable(1);
  foreach (behind[n]) begin
    again = repost_copy(behind[n], {behind[n].name, " again"});
    host.post_descriptor(again);
  end
  host.wait_all();
endtask

task automatic test_halt_clear();
  busy_memory();
  start_engine(3);
  halt_and_clear(0, RSY_DD_REG_DESC_BASE_LO, "DESC_BASE_LO");
  halt_and_clear(2, RSY_DD_REG_DESC_BASE_HI, "DESC_BASE_HI");
  halt_and_clear(1, RSY_DD_REG_DESC_SIZE, "DESC_SIZE");
  finish_jobs();
  check_quiet_windows();
  require(u_hbm.injected_errors == 3, $sformatf("%0d of 3 errors were injected",
                                                u_hbm.injected_errors));
endtask

// HALT and ABORT_DONE events against a clearing write in the same cycle

localparam longint unsigned MEET_ABORT_AT = 700;

// from reset: kind 0 halts on the first descriptor read, kind 1 aborts a job with reads open.
// A harmless IRQ_STATUS write times the APB path, then the clear lands offset cycles after
// ENABLE (none when offset is 0).
task automatic meet_round(int unsigned kind, longint unsigned offset, output longint unsigned event_at,
                          output longint unsigned clear_at, output longint unsigned write_delay,
                          output longint unsigned abort_at, output bit [31:0] after);
  rsy_dd_job job;
  longint unsigned base;
  longint unsigned issue;
  bit [31:0] mask = (kind == 0) ? (1 << RSY_DD_IRQ_HALT) : (1 << RSY_DD_IRQ_ABORT_DONE);
  restart_block(4, event_round++);
  halt_events.delete();
  abort_done_events.delete();
  slow_memory();
  host.setup_ring(2);
  host.write_ok(RSY_DD_REG_IRQ_ENABLE, mask);
  job = random_job("meet", shape(LOG2R + 2, 0, LOG2R, 8 * BEAT_SAMPLES, 0, 1));
  host.post_descriptor(job);
  if (kind == 0)
    u_hbm.inject_read_error(1, SLVERR, -1, RSY_DD_DESC_ID, RSY_DD_DESC_ID, job.slot, job.slot + 64);
  else job.allowed_status = (1 << RSY_DD_ST_OK) | (1 << RSY_DD_ST_ABORTED);
  host.enable(1);
  base = cycles;
  issue = cycles;
  host.write_ok(RSY_DD_REG_IRQ_STATUS, 0);
  #1;
  write_delay = status_clears[0] - issue;
  abort_at = 0;
  if (kind == 1) begin
    wait_cycles_until(base + MEET_ABORT_AT);
    host.write_ok(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ABORT);
    #1;
    abort_at = abort_writes[0] - base;
  end
  if (offset != 0) begin
    wait_cycles_until(base + offset);
    host.write_ok(RSY_DD_REG_IRQ_STATUS, mask);
    #1;
  end
  while ((kind == 0 ? halt_events.size() : abort_done_events.size()) == 0 && cycles - base < 40000)
    @(posedge clk);
  host.idle(8);
  host.read_ok(RSY_DD_REG_IRQ_STATUS, after);
  @(posedge clk);
  require(irq === |(after & mask), $sformatf("irq %0b with IRQ_STATUS 0x%0h and IRQ_ENABLE 0x%0h",
                                             irq, after, mask));
  event_at = 0;
  if (kind == 0 && halt_events.size() > 0) event_at = halt_events[0] - base;
  if (kind == 1 && abort_done_events.size() > 0) event_at = abort_done_events[0] - base;
  clear_at = (status_clears.size() > 1) ? status_clears[1] - base : 0;
  forget_pending();
endtask

task automatic test_irq_meet();
  string names[2] = '{"HALT", "ABORT_DONE"};
  int unsigned bits[2] = '{RSY_DD_IRQ_HALT, RSY_DD_IRQ_ABORT_DONE};
  rsy_dd_job jobs[$];
  for (int unsigned kind = 0; kind < 2; kind++) begin
    longint unsigned event_at;
    longint unsigned event_free;
    longint unsigned clear_at;
    longint unsigned delay;
    longint unsigned abort_at;
    bit [31:0] after;
    bit met = 0;
    meet_round(kind, 0, event_free, clear_at, delay, abort_at, after);
    require(event_free > 0, $sformatf("no %0s event", names[kind]));
    require(after[bits[kind]], $sformatf("IRQ_STATUS 0x%0h lacks %0s", after, names[kind]));
    require(kind == 0 || event_free > abort_at + 10, $sformatf(
            "ABORT_DONE %0d cycles after the abort leaves no room for a clear before it",
            event_free - abort_at));
    for (int delta = -3; delta <= 3; delta++) begin
      meet_round(kind, longint'(event_free) + delta - longint'(delay), event_at, clear_at, delay,
                 abort_at, after);
      require(clear_at != 0, "the clearing write was not seen");
      if (clear_at == event_at) met = 1;
      require(after[bits[kind]] == (clear_at <= event_at), $sformatf(
              "clear in cycle %0d, %0s event in %0d: IRQ_STATUS 0x%0h", clear_at, names[kind],
              event_at, after));
    end
    require(met, $sformatf("no round put the clear in the %0s event's cycle", names[kind]));
    $display("%0s: %0s event %0d cycles after ENABLE, clears from %0d to %0d", test_name,
             names[kind], event_free, event_free - 3, event_free + 3);
  end

  // the engine runs after the rounds
  restart_block(4, event_round++);
  busy_memory();
  start_engine(3);
  for (int n = 0; n < 2; n++) jobs.push_back(mixed_job($sformatf("after the rounds %0d", n)));
  post_all(jobs);
  finish_jobs();
endtask

// LO reads hold HI, counter by counter, with the HI half moved through the hierarchy between
// the two reads

function automatic bit [31:0] counter_high(int unsigned n);
  case (n)
    0: return u_dut.u_regs.u_out_samples.high_q;
    1: return u_dut.u_regs.u_sat_samples.high_q;
    2: return u_dut.u_regs.u_busy.high_q;
    3: return u_dut.u_regs.u_wait_ring.high_q;
    default: return u_dut.u_regs.u_wait_out.high_q;
  endcase
endfunction

task automatic set_counter_high(int unsigned n, bit [31:0] value);
  @(negedge clk);
  case (n)
    0: u_dut.u_regs.u_out_samples.high_q = value;
    1: u_dut.u_regs.u_sat_samples.high_q = value;
    2: u_dut.u_regs.u_busy.high_q = value;
    3: u_dut.u_regs.u_wait_ring.high_q = value;
    default: u_dut.u_regs.u_wait_out.high_q = value;
  endcase
endtask

task automatic test_counter_hold();
  bit [15:0] lows[5] = '{RSY_DD_REG_OUT_SAMPLES_LO, RSY_DD_REG_SAT_SAMPLES_LO, RSY_DD_REG_BUSY_LO,
                         RSY_DD_REG_WAIT_RING_LO, RSY_DD_REG_WAIT_OUT_LO};
  string names[5] = '{"OUT_SAMPLES", "SAT_SAMPLES", "BUSY", "WAIT_RING", "WAIT_OUT"};
  rsy_dd_job job;
  rsy_dd_desc_t desc;
  int unsigned rows[][];
  busy_memory();
  u_hbm.set_ready(80, 30, 30);
  start_engine(3);
  desc = shape(LOG2R + 1, 0, LOG2R, 4 * BEAT_SAMPLES, 0, 0);
  random_rows(1 << desc.c, desc.len, (65536 >> LOG2R) - 100, (65536 >> LOG2R) + 100, rows);
  job = place("saturating", desc, rows, no_entries);
  host.post_descriptor(job);
  host.wait_all();
  host.idle(20);

  foreach (lows[n]) begin
    bit [31:0] low;
    bit [31:0] again;
    bit [31:0] held;
    bit [31:0] high;
    bit [31:0] moved;
    host.read_ok(lows[n], low);
    held = counter_high(n);
    moved = held ^ 32'h5a5a_0001;
    set_counter_high(n, moved);
    host.read_ok(lows[n] + 4, high);
    require(high == held, $sformatf("%0s_HI reads 0x%08h after its LO read, HI was 0x%08h then",
                                    names[n], high, held));
    set_counter_high(n, held ^ 32'h0000_ff00);
    host.read_ok(lows[n] + 4, high);
    require(high == held, $sformatf("%0s_HI read twice gives 0x%08h, then 0x%08h", names[n],
                                    held, high));
    host.read_ok(lows[n], again);
    host.read_ok(lows[n] + 4, high);
    require(again == low && high == (held ^ 32'h0000_ff00), $sformatf(
            "%0s reads 0x%08h_%08h after a new LO read, expected 0x%08h_%08h", names[n], high,
            again, held ^ 32'h0000_ff00, low));
    set_counter_high(n, held);
  end
  host.final_checks();
  require(job.status == RSY_DD_ST_OK, "the job failed");
endtask

// BUSY from job_start to the record B, and WAIT_OUT from the network's output handshake

longint unsigned out_refused = 0;

always @(posedge clk) begin
  if (in_reset) out_refused = 0;
  else if (u_dut.tree_out_valid === 1'b1 && u_dut.out_tree_ready !== 1'b1) out_refused++;
end

// the same jobs for both: mixed shapes, an invalid descriptor and a read error, with W held back
task automatic source_jobs();
  rsy_dd_job jobs[$];
  rsy_dd_job job;
  rsy_dd_desc_t desc;
  busy_memory();
  u_hbm.set_ready(80, 20, 15);
  start_engine(3);
  for (int n = 0; n < 5; n++) jobs.push_back(mixed_job($sformatf("mixed %0d", n)));
  desc = shape(C_MIN, 0, 1, BEAT_SAMPLES, 0, 0);
  desc.tout = 0;
  desc.in_base = host.allocate(4096);
  desc.out_base = host.allocate(4096);
  job = new("invalid", desc);
  jobs.push_back(job);
  job = random_job("read error", shape(LOG2R + 2, 0, LOG2R, 2 * BEAT_SAMPLES, 0, LOG2R));
  job.allowed_status = 1 << RSY_DD_ST_READ_ERROR;
  u_hbm.inject_read_error(rnd.range(2, 10), SLVERR, -1, 0, RSY_DD_RD_TAGS - 1,
                          job.desc.in_base, job.desc.in_base + input_bytes(job.desc));
  jobs.push_back(job);
  jobs.push_back(mixed_job("last"));
  post_all(jobs);
  finish_jobs();
endtask

task automatic test_busy_span();
  longint unsigned busy = 0;
  longint unsigned value;
  source_jobs();
  foreach (host.completed[j]) busy += host.completed[j].record_b - start_of(host.completed[j]) + 1;
  host.read64(RSY_DD_REG_BUSY_LO, value);
  require(value == busy, $sformatf(
          "BUSY reads %0d, the records' starts to their B inclusive give %0d over %0d jobs", value, busy,
          host.completed.size()));
endtask

task automatic test_wait_out_handshake();
  source_jobs();
  require(out_refused > 0, "the output buffer never refused the network");
  expect_counter(RSY_DD_REG_WAIT_OUT_LO, out_refused, "WAIT_OUT against the output handshake");
  $display("%0s: WAIT_OUT %0d", test_name, out_refused);
endtask

// A stopped job offers no new read or output burst later than the stop rule allows, which the
// error tests' stop watch checks at the port, and its record waits for its own table reads as well
// as its row reads. The bursts still to come at each stop are counted here.
bit stop_watch = 0;
rsy_dd_job stopped_job;
longint unsigned stops_before = 0;
int unsigned stops = 0;
int unsigned rows_total[rsy_dd_job];
int unsigned outs_total[rsy_dd_job];
int unsigned rows_left[rsy_dd_job];
int unsigned outs_left[rsy_dd_job];
bit quiet_aw_waiting = 0;

always @(posedge clk) begin
  if (in_reset || !stop_watch) begin
    quiet_aw_waiting = 0;
    stops_before = stop_counts[STOP_READ] + stop_counts[STOP_WRITE] + stop_counts[STOP_ABORT];
  end else begin
    automatic rsy_dd_job job = monitor.order.size() > 0 ? monitor.order[0] : null;
    automatic longint unsigned stops_now = stop_counts[STOP_READ] + stop_counts[STOP_WRITE]
        + stop_counts[STOP_ABORT];
    if (stops_now != stops_before && stop_owner != null) begin
      stopped_job = stop_owner;
      stops++;
      if (rows_total.exists(stop_owner)) begin
        rows_left[stop_owner] = rows_total[stop_owner] - stop_owner.row_bursts;
        outs_left[stop_owner] = outs_total[stop_owner] - stop_owner.out_bursts.size();
      end
    end
    stops_before = stops_now;
    if (axi_awvalid === 1'b1 && !quiet_aw_waiting && job != null && axi_awaddr == job.slot)
      foreach (u_hbm.reads[i])
      if (u_hbm.reads[i].id == RSY_DD_TABLE_ID
          && job.holds_table_read(u_hbm.reads[i].address, u_hbm.reads[i].beats))
        fail($sformatf("%0s: completion record offered with table read 0x%0h open", job.name,
                       u_hbm.reads[i].address));
    quiet_aw_waiting = axi_awvalid === 1'b1 && axi_awready !== 1'b1;
  end
end

function automatic void count_totals(rsy_dd_job job);
  int unsigned reads[bit [47:0]];
  int unsigned writes[bit [47:0]];
  int unsigned total = 0;
  host.expected_reads(job, job.model.groups(), reads);
  foreach (reads[key]) total += reads[key];
  rows_total[job] = total;
  total = 0;
  host.expected_writes(job, job.model.groups(), writes);
  foreach (writes[key]) total += writes[key];
  outs_total[job] = total;
endfunction

task automatic test_stop_quiet();
  rsy_dd_job jobs[$];
  rsy_dd_job stopped[$];
  rsy_dd_job job;
  rsy_dd_job aborted;
  int unsigned c = (C_MAX < 9) ? C_MAX : 9;
  bit [31:0] value;
  slow_memory();
  start_engine(4);
  stop_watch = 1;
  drain_watch = 1;

  job = random_job("row SLVERR", shape(LOG2R + 3, 0, LOG2R, 8 * BEAT_SAMPLES, 0, 2));
  job.allowed_status = 1 << RSY_DD_ST_READ_ERROR;
  u_hbm.inject_read_error(rnd.range(8, 20), SLVERR, -1, 0, RSY_DD_RD_TAGS - 1, job.desc.in_base,
                          job.desc.in_base + input_bytes(job.desc));
  stopped.push_back(job);
  jobs.push_back(job);
  jobs.push_back(mixed_job("after row SLVERR"));

  job = table_job("later table burst DECERR", c, 4 * BEAT_SAMPLES);
  job.allowed_status = 1 << RSY_DD_ST_READ_ERROR;
  u_hbm.inject_read_error(2, DECERR, -1, RSY_DD_TABLE_ID, RSY_DD_TABLE_ID, job.desc.table_base,
                          job.desc.table_base + job.table_bytes());
  stopped.push_back(job);
  jobs.push_back(job);
  jobs.push_back(table_job("after table DECERR", LOG2R + 2, 2 * BEAT_SAMPLES));

  job = random_job("output SLVERR", shape(LOG2R + 3, 0, LOG2R, 8 * BEAT_SAMPLES, 1, 2));
  job.allowed_status = 1 << RSY_DD_ST_WRITE_ERROR;
  u_hbm.inject_write_error(rnd.range(2, 6), SLVERR, job.desc.out_base,
                           job.desc.out_base + output_bytes(job.desc));
  stopped.push_back(job);
  jobs.push_back(job);
  jobs.push_back(mixed_job("after output SLVERR"));

  job = random_job("row DECERR on one beat", shape(LOG2R + 3, 0, LOG2R, 8 * BEAT_SAMPLES, 1, 2));
  job.allowed_status = 1 << RSY_DD_ST_READ_ERROR;
  u_hbm.inject_read_error(rnd.range(20, 40), DECERR, 0, 0, RSY_DD_RD_TAGS - 1, job.desc.in_base,
                          job.desc.in_base + input_bytes(job.desc));
  stopped.push_back(job);
  jobs.push_back(job);

  job = stop_job("RANGE in super-group 2", 3, 4 * BEAT_SAMPLES, 2);
  require(job.model.status == RSY_DD_ST_RANGE, "the RANGE job is not RANGE in the model");
  jobs.push_back(job);
  jobs.push_back(mixed_job("after RANGE"));

  foreach (jobs[j]) if (jobs[j].model.rule == 0) count_totals(jobs[j]);
  post_all(jobs);
  host.wait_all();

  // abort once output writes are open
  aborted = random_job("aborted", shape(LOG2R + 3, 0, LOG2R, 8 * BEAT_SAMPLES, 0, 2));
  aborted.allowed_status = 1 << RSY_DD_ST_ABORTED;
  count_totals(aborted);
  stopped.push_back(aborted);
  host.post_descriptor(aborted);
  while (u_hbm.write_outstanding == 0 && !aborted.record_offered) @(posedge clk);
  host.write_ok(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ABORT);
  wait_status(RSY_DD_STS_ABORT_DONE, 1, "abort");
  host.read_ok(RSY_DD_REG_IRQ_STATUS, value);
  host.write_ok(RSY_DD_REG_IRQ_STATUS, value);
  host.enable(1);
  jobs.delete();
  jobs.push_back(mixed_job("after the abort"));
  post_all(jobs);
  finish_jobs();
  stop_watch = 0;
  drain_watch = 0;

  foreach (stopped[j]) begin
    require(rows_left.exists(stopped[j]), $sformatf("%0s: no stop event seen at the port",
                                                    stopped[j].name));
    if (rows_left.exists(stopped[j]))
      require(rows_left[stopped[j]] > 0 || outs_left[stopped[j]] > 0, $sformatf(
              "%0s stopped with no read or write left to hold back", stopped[j].name));
    if (rows_left.exists(stopped[j]))
      $display("%0s: %0s stopped with %0d row bursts and %0d output bursts left", test_name,
               stopped[j].name, rows_left[stopped[j]], outs_left[stopped[j]]);
  end
  require(stops >= stopped.size(), $sformatf("%0d stops seen at the port", stops));
endtask

// APB accesses started while rst_n is low wait and complete after the release
task automatic test_apb_in_reset();
  rsy_dd_job jobs[$];
  bit [31:0] value;
  bit slverr;
  bit done;
  busy_memory();
  start_engine(3);
  host.write_ok(RSY_DD_REG_IRQ_ENABLE, 32'h2);
  for (int round = 0; round < 2; round++) begin
    rsy_dd_apb_driver apb = host.apb;
    bit write = round == 1;
    int unsigned hold = rnd.range(3, 10);
    done = 0;
    @(negedge clk);
    rst_n = 0;
    apb.expect_one_wait = 0;
    fork
      begin
        if (write) apb.access(1, RSY_DD_REG_IRQ_ENABLE, 32'h5, value, slverr);
        else apb.access(0, RSY_DD_REG_CONFIG, 0, value, slverr);
        done = 1;
      end
    join_none
    repeat (hold) begin
      @(posedge clk);
      #1;
      require(ports_quiet(), "a port is not quiet in reset with an APB access waiting");
      require(!done, "an APB access completed in reset");
    end
    @(negedge clk);
    rst_n = 1;
    for (int unsigned waited = 0; waited < 40 && !done; waited++) @(posedge clk);
    require(done, $sformatf("the APB %0s started in reset did not complete within 40 cycles of the release",
                            write ? "write" : "read"));
    wait (done);
    @(negedge clk);
    apb.expect_one_wait = 1;
    require(!slverr, $sformatf("the APB %0s started in reset returned PSLVERR",
                               write ? "write" : "read"));
    if (!write) require(value == CONFIG_VALUE, $sformatf(
                        "the read of CONFIG started in reset returned 0x%08h", value));
    progress($sformatf("round %0d: completed %0d wait states after it started", round,
                       apb.last_waits));

    // a fresh host, then the register the write reached
    monitor = new();
    monitor.verbose = host.verbose;
    host = new(host_if, monitor, seed + round + 1);
    host.verbose = monitor.verbose;
    host.next_address += longint'(round + 1) * SPARE_SPAN;
    host.read_expect(RSY_DD_REG_IRQ_ENABLE, write ? 32'h5 : 32'h0, "IRQ_ENABLE after the access");
    host.read_expect(RSY_DD_REG_JOBS, 0, "JOBS after the reset");
  end
  host.write_ok(RSY_DD_REG_IRQ_ENABLE, 0);
  busy_memory();
  start_engine(3);
  for (int n = 0; n < 2; n++) jobs.push_back(mixed_job($sformatf("after the resets %0d", n)));
  post_all(jobs);
  finish_jobs();
endtask

// ring registers refused while BUSY holds with no job running: a descriptor read open with
// ENABLE clear, and reads and writes draining after an abort
task automatic test_ring_busy_drain();
  rsy_dd_job job;
  rsy_dd_job jobs[$];
  bit [31:0] status;
  slow_memory();
  start_engine(3);

  job = random_job("fetched as ENABLE clears", shape(LOG2R + 1, 0, LOG2R, 2 * BEAT_SAMPLES, 0, 1));
  host.post_descriptor(job);
  while (monitor.descriptor_reads == 0) @(posedge clk);
  host.enable(0);
  host.read_ok(RSY_DD_REG_STATUS, status);
  require(status[RSY_DD_STS_BUSY] && !status[RSY_DD_STS_IDLE] && !job.desc_returned,
          $sformatf("STATUS 0x%02h with a descriptor read open and no job", status));
  expect_ring_refused("descriptor read open, ENABLE clear");
  require(read_open(RSY_DD_DESC_ID), "the descriptor read returned before the ring writes");
  host.enable(1);
  host.wait_completion(job);

  job = random_job("aborted", shape(LOG2R + 3, 0, LOG2R, 8 * BEAT_SAMPLES, 0, 2));
  job.allowed_status = 1 << RSY_DD_ST_ABORTED;
  host.post_descriptor(job);
  while (u_hbm.write_outstanding == 0 && !job.record_offered) @(posedge clk);
  host.write_ok(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ABORT);
  host.read_ok(RSY_DD_REG_STATUS, status);
  require(status[RSY_DD_STS_BUSY] && !status[RSY_DD_STS_IDLE], $sformatf(
          "STATUS 0x%02h while the abort drains", status));
  expect_ring_refused("draining after an abort");
  require(u_hbm.reads.size() > 0, "the reads drained before the ring writes");
  wait_status(RSY_DD_STS_ABORT_DONE, 1, "abort");
  host.wait_all();
  wait_status(RSY_DD_STS_IDLE, 1, "after the abort");

  // idle, so the ring moves
  host.setup_ring(4);
  host.enable(1);
  for (int n = 0; n < 3; n++) jobs.push_back(mixed_job($sformatf("after the move %0d", n)));
  post_all(jobs);
  finish_jobs();
endtask

// saturations of a stopped job are those of the samples it wrote. Even samples at shift 0 never
// sum to 65,535, so a written sample saturated exactly when it reads 65,535.

function automatic rsy_dd_job even_job(string name, int unsigned extra, int range_group,
                                      int unsigned beats = 4);
  int unsigned room = 8;
  rsy_dd_desc_t desc = shape(LOG2R + extra, 0, LOG2R, beats * BEAT_SAMPLES, 0, 0);
  int unsigned rows[][];
  int unsigned entries[];
  if (range_group >= 0) begin
    desc.len += room;
    desc.in_pitch = (longint'(desc.len) * 2 + 63) / 64 * 64;
    desc.use_table = 1;
    entries = new[1 << desc.c];
    foreach (entries[r]) entries[r] = rnd.range(0, room);
    entries[range_group*ROWS+rnd.range(0, ROWS-1)] = room + 1;
  end
  random_rows(1 << desc.c, desc.len, (65536 >> LOG2R) - 300, (65536 >> LOG2R) + 300, rows);
  foreach (rows[r, t]) rows[r][t] &= ~32'h1;
  return place(name, desc, rows, entries);
endfunction

function automatic longint unsigned written_saturations(rsy_dd_job job);
  longint unsigned count = 0;
  foreach (job.out_bursts[b])
  for (longint unsigned offset = 0; offset < job.out_bursts[b].beats * DD_BEAT; offset += 2) begin
    longint unsigned address = job.out_bursts[b].address + offset;
    bit [31:0] word = host.memory.read32(address & ~64'h3);
    if ((address[1] ? word[31:16] : word[15:0]) == 16'hffff) count++;
  end
  return count;
endfunction

task automatic test_stopped_saturation();
  rsy_dd_job jobs[$];
  rsy_dd_job stopped[$];
  rsy_dd_job job;
  longint unsigned total = 0;
  slow_memory();
  start_engine(3);

  job = even_job("row SLVERR in super-group 5", 3, -1);
  job.allowed_status = 1 << RSY_DD_ST_READ_ERROR;
  u_hbm.inject_read_error(1, SLVERR, -1, 0, RSY_DD_RD_TAGS - 1, group_rows(job, 5),
                          job.desc.in_base + input_bytes(job.desc));
  jobs.push_back(job);
  stopped.push_back(job);
  job = even_job("RANGE in super-group 12", 4, 12, 64);
  require(job.model.status == RSY_DD_ST_RANGE, "the RANGE job is not RANGE in the model");
  jobs.push_back(job);
  stopped.push_back(job);
  jobs.push_back(even_job("whole", 1, -1));
  foreach (jobs[j]) host.fill(jobs[j].desc.out_base, output_bytes(jobs[j].desc), 32'h1234_5678);
  post_all(jobs);
  host.wait_all();

  job = even_job("aborted", 3, -1);
  job.allowed_status = 1 << RSY_DD_ST_ABORTED;
  host.fill(job.desc.out_base, output_bytes(job.desc), 32'h1234_5678);
  stopped.push_back(job);
  host.post_descriptor(job);
  while (job.out_bursts.size() < 4 && !job.record_offered) @(posedge clk);
  host.write_ok(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ABORT);
  wait_status(RSY_DD_STS_ABORT_DONE, 1, "abort");
  host.enable(1);
  finish_jobs();

  foreach (stopped[j]) begin
    longint unsigned expected = written_saturations(stopped[j]);
    total += stopped[j].model.saturated();
    require(stopped[j].checked && stopped[j].record[RSY_DD_CW_SATURATED] == expected, $sformatf(
            "%0s: %0d saturations recorded, %0d in the %0d output bursts written (model %0d in all)",
            stopped[j].name, stopped[j].record[RSY_DD_CW_SATURATED], expected,
            stopped[j].out_bursts.size(), stopped[j].model.saturated()));
    $display("%0s: %0s wrote %0d bursts holding %0d saturations, recorded %0d", test_name,
             stopped[j].name, stopped[j].out_bursts.size(), expected,
             stopped[j].record[RSY_DD_CW_SATURATED]);
  end
  require(total > 0, "the stopped jobs saturate nothing");
endtask

// RANGE after outputs have been written: rows long enough that the walker cannot reach the
// failing super-group before earlier ones are written, and the written bursts read back after
// the next job

function automatic rsy_dd_job long_range_job(string name, int unsigned term, int unsigned group);
  int unsigned room = 24;
  rsy_dd_desc_t desc = shape(LOG2R + 4, 0, LOG2R, 64 * BEAT_SAMPLES, term % 2, LOG2R);
  int unsigned rows[][];
  int unsigned entries[];
  desc.len += room;
  desc.in_pitch = (longint'(desc.len) * (desc.narrow ? 1 : 2) + 63) / 64 * 64;
  desc.use_table = 1;
  entries = new[1 << desc.c];
  foreach (entries[r]) entries[r] = rnd.range(0, room);
  entries[group*ROWS+term] = room + 1;
  random_rows(1 << desc.c, desc.len, 0, desc.narrow ? 255 : 65535, rows);
  return place(name, desc, rows, entries);
endfunction

function automatic void check_written(rsy_dd_job job);
  int unsigned wrong = 0;
  foreach (job.out_bursts[b])
  for (longint unsigned offset = 0; offset < job.out_bursts[b].beats * DD_BEAT; offset += 2) begin
    longint unsigned address = job.out_bursts[b].address + offset;
    bit [31:0] word = host.memory.read32(address & ~64'h3);
    bit [15:0] sample = address[1] ? word[31:16] : word[15:0];
    int expected = job.model.expected_at(address);
    if (expected < 0 || sample != expected[15:0]) begin
      if (wrong++ < 4)
        fail($sformatf("%0s: written output 0x%0h holds 0x%04h, expected %0s", job.name, address,
                       sample, expected < 0 ? "no write there" : $sformatf("0x%04h", expected)));
    end
  end
endfunction

task automatic test_range_after_output();
  rsy_dd_job jobs[$];
  rsy_dd_job stopped[$];
  bit [31:0] pattern = 32'h3c3c_c3c3;
  busy_memory();
  start_engine(4);
  for (int unsigned n = 0; n < 2; n++) begin
    int unsigned term = n ? (1 << LOG2R) - 1 : 0;
    rsy_dd_job job = long_range_job($sformatf("one past at i = %0d in super-group 12", term), term,
                                    12);
    require(job.model.status == RSY_DD_ST_RANGE && job.model.range_group == 12, $sformatf(
            "%0s: model gives status %0d in super-group %0d", job.name, job.model.status,
            job.model.range_group));
    host.fill(job.desc.out_base, output_bytes(job.desc), pattern);
    jobs.push_back(job);
    stopped.push_back(job);
    jobs.push_back(table_job($sformatf("after i = %0d", term), LOG2R + 2, 2 * BEAT_SAMPLES));
  end
  post_all(jobs);
  finish_jobs();
  foreach (stopped[j]) begin
    require(stopped[j].status == RSY_DD_ST_RANGE, $sformatf("%0s completed with status %0d",
                                                            stopped[j].name, stopped[j].status));
    require(stopped[j].out_bursts.size() > 0, $sformatf("%0s wrote nothing before RANGE",
                                                        stopped[j].name));
    check_written(stopped[j]);
    check_unwritten(stopped[j], pattern);
    $display("%0s: %0s wrote %0d output bursts before it stopped", test_name, stopped[j].name,
             stopped[j].out_bursts.size());
  end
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
    "register_spec_map": test_register_spec_map();
    "reset_registers": test_reset_registers();
    "random_start_map": test_random_start_map();
    "halt_clear": test_halt_clear();
    "irq_meet": test_irq_meet();
    "counter_hold": test_counter_hold();
    "busy_span": test_busy_span();
    "wait_out_handshake": test_wait_out_handshake();
    "stop_quiet": test_stop_quiet();
    "apb_in_reset": test_apb_in_reset();
    "ring_busy_drain": test_ring_busy_drain();
    "stopped_saturation": test_stopped_saturation();
    "range_after_output": test_range_after_output();
    default: handled = 0;
  endcase
  if (!handled) run_ctl_tests(name, handled);
endtask

`include "rsy_dd_ctl_tests.svh"

// start, stop and register timing tests and the throughput over output pitches, included in the
// body of rsy_dd_tb after rsy_dd_reg_tests.svh

`ifndef RSY_NETLIST
// these use the restart and abort helpers of the error tests, which the netlist build leaves out

// start race

localparam int unsigned RACE_INVALID = 0;
localparam int unsigned RACE_RANGE = 1;
localparam int unsigned RACE_READ = 2;
localparam int unsigned RACE_ABORT = 3;
localparam int unsigned RACE_KINDS = 4;
localparam int unsigned RACE_SPAN = 3 * ROWS + 16;
localparam int unsigned RACE_GAP_MAX = 1024;
localparam bit [15:0] RACE_FILL = 16'ha55a;

typedef struct {
  longint unsigned base;
  longint unsigned failing_start;
  longint unsigned next_start;
  int abort_offset;
  int unsigned status;
} race_result_t;

string race_names[RACE_KINDS] = '{"invalid", "range", "read_error", "abort"};
int unsigned race_hits[RACE_KINDS][RACE_GAP_MAX];
int unsigned race_rounds[RACE_KINDS];

// a short job that fails in its first super-group, shaped by variant
function automatic rsy_dd_job race_failing(int unsigned kind, int unsigned variant);
  int unsigned c = LOG2R + 1 + variant % 2;
  int unsigned k = 1 + variant % LOG2R;
  int unsigned rows[][];
  int unsigned entries[];
  rsy_dd_desc_t desc;
  rsy_dd_job job;
  case (kind)
    RACE_INVALID: begin
      desc = shape(c, 0, k, 2 * BEAT_SAMPLES, variant % 2, 1);
      case (variant % 3)
        0: desc.shift = 16;
        1: desc.k = 0;
        default: desc.len -= 1;
      endcase
      job = new($sformatf("invalid variant %0d", variant), desc);
    end
    RACE_RANGE: begin
      int unsigned room = 8;
      desc = shape(c, 0, k, 2 * BEAT_SAMPLES, variant % 2, k);
      desc.len += room;
      desc.in_pitch = (longint'(desc.len) * (desc.narrow ? 1 : 2) + 63) / 64 * 64;
      desc.use_table = 1;
      entries = new[1 << c];
      foreach (entries[r]) entries[r] = rnd.range(0, room);
      entries[0] = room + 1;
      random_rows(1 << c, desc.len, 0, desc.narrow ? 255 : 65535, rows);
      job = place($sformatf("RANGE at row 0, variant %0d", variant), desc, rows, entries);
      if (job.model.range_group != 0)
        fail($sformatf("%0s: the model finds RANGE in super-group %0d", job.name,
                       job.model.range_group));
    end
    RACE_READ: begin
      // rows on 512-byte blocks, so the first burst of every row has at least two beats
      desc = shape(c, 0, k, 2 * BEAT_SAMPLES, variant % 2, k);
      desc.in_pitch = (desc.in_pitch + RSY_DD_BLOCK_BYTES - 1) / RSY_DD_BLOCK_BYTES
          * RSY_DD_BLOCK_BYTES;
      job = random_job($sformatf("read error, variant %0d", variant), desc);
      job.allowed_status = 1 << RSY_DD_ST_READ_ERROR;
    end
    default: begin
      desc = shape(c, 0, k, 4 * BEAT_SAMPLES, variant % 2, k);
      job = random_job($sformatf("aborted, variant %0d", variant), desc);
      job.allowed_status = (1 << RSY_DD_ST_OK) | (1 << RSY_DD_ST_ABORTED);
    end
  endcase
  return job;
endfunction

function automatic rsy_dd_job race_next(int unsigned variant);
  case (variant % 3)
    0: return random_job("next", shape(LOG2R + 1, 0, LOG2R, 2 * BEAT_SAMPLES, 0, LOG2R));
    1: return random_job("next", shape(LOG2R, 1, LOG2R - 1, BEAT_SAMPLES, 1, 1));
    default: return random_job("next", shape(LOG2R + 2, 2, 2, 3 * BEAT_SAMPLES, 0, 2));
  endcase
endfunction

function automatic longint unsigned race_start(rsy_dd_job job);
  return job.record_offer - job.record[RSY_DD_CW_CYCLES];
endfunction

// One run from reset: the failing job and the next one posted together, AWREADY held low from
// the first AW offer for stall cycles, and for an abort the CTRL write issued at abort_issue
// cycles after ENABLE (none at 0). The read error lands on error_beat of the first row burst.
task automatic race_round(int unsigned kind, int unsigned variant, int unsigned latency,
                          int unsigned stall, int error_beat, longint unsigned abort_issue,
                          output race_result_t result);
  rsy_dd_job failing;
  rsy_dd_job next;
  bit released = 0;
  longint unsigned p = 0;
  longint unsigned later;

  restart_block(4);
  u_hbm.set_latency(latency, latency);
  u_hbm.set_r_stalls(0);
  u_hbm.set_ready(100, 0, 100);
  u_hbm.set_b_latency(1);
  host.setup_ring(3);
  failing = race_failing(kind, variant);
  next = race_next(variant);
  if (failing.model.rule == 0)
    host.fill(failing.desc.out_base, output_bytes(failing.desc), {RACE_FILL, RACE_FILL});
  host.fill(next.desc.out_base, output_bytes(next.desc), {RACE_FILL, RACE_FILL});
  if (kind == RACE_READ)
    u_hbm.inject_read_error(1, SLVERR, error_beat, 0, RSY_DD_RD_TAGS - 1, failing.desc.in_base,
                            failing.desc.in_base + input_bytes(failing.desc));
  host.post_descriptor(failing, 0);
  host.post_descriptor(next, 0);
  host.ring_doorbell();

  fork
    begin
      longint unsigned limit = cycles + 40000;
      while (monitor.aw_offers == 0 && cycles < limit) @(negedge clk);
      repeat (stall) @(negedge clk);
      u_hbm.set_ready(100, 100, 100);
      released = 1;
    end
  join_none

  host.enable(1);
  result.base = cycles;
  if (abort_issue != 0) begin
    wait_cycles_until(result.base + abort_issue);
    abort_now(p);
    host.enable(1);
  end
  host.wait_completion(next);
  while (!released) @(posedge clk);
  host.final_checks();

  result.failing_start = race_start(failing);
  result.next_start = race_start(next);
  result.abort_offset = (p != 0) ? int'(p) - int'(result.failing_start) : 0;
  result.status = failing.status;

  // the failing job
  if (abort_issue != 0) begin
    automatic int unsigned expected = (failing.record_offer <= p + 2) ? RSY_DD_ST_OK
        : RSY_DD_ST_ABORTED;
    require(failing.status == expected, $sformatf(
            "%0s: status %0d with its record AW at P + %0d, expected %0d", failing.name,
            failing.status, int'(failing.record_offer) - int'(p), expected));
  end
  if (failing.model.rule == 0) void'(check_stopped_output(failing, RACE_FILL));

  // the next job starts after the failing record's B and its own descriptor, within the bound
  later = failing.record_b;
  if (next.desc_returned && next.desc_return > later) later = next.desc_return;
  require(result.next_start >= failing.record_b && result.next_start <= later + RECORD_LIMIT,
          $sformatf("next job started at %0d, failing record B at %0d, its descriptor at %0d",
                    result.next_start, failing.record_b, next.desc_return));
  if (abort_issue == 0 && next.desc_returned && next.desc_return < failing.record_b)
    require(next.first_row_offer - failing.record_b <= 32, $sformatf(
            "next job's first row read %0d cycles after the failing record's B",
            next.first_row_offer - failing.record_b));
  if (host.verbose > 0)
    $display("race %0s variant %0d latency %0d stall %0d: starts %0d apart, status %0d",
             race_names[kind], variant, latency, stall,
             result.next_start - result.failing_start, result.status);
endtask

// the gap between the two starts, counted for the kind
task automatic race_count(int unsigned kind, race_result_t result);
  longint unsigned gap = result.next_start - result.failing_start;
  race_rounds[kind]++;
  if (gap < RACE_GAP_MAX) race_hits[kind][gap]++;
endtask

// One kind. Two runs of AWREADY stalls at the shortest latency, each with its own shapes,
// error beat and abort cycle, then latencies with all of those varied. An abort round first runs
// without the abort to find the job's start.
task automatic race_kind(int unsigned kind);
  race_result_t result;
  int error_beats[3] = '{-1, 0, 1};
  int unsigned lowest = RACE_GAP_MAX;
  int unsigned missing = 0;
  int unsigned highest = 0;
  int p_offset = 2;
  int unsigned stalls = RACE_SPAN + 8;
  int unsigned rounds = 2 * (stalls + 1) + RACE_SPAN / 3;

  for (int unsigned n = 0; n < rounds; n++) begin
    int unsigned sweep = (n <= stalls) ? 0 : (n <= 2 * stalls + 1) ? 1 : 2;
    int unsigned stall = (sweep == 2) ? 0 : n % (stalls + 1);
    int unsigned latency = (sweep == 2) ? 2 + 3 * (n - 2 * (stalls + 1)) : 1;
    int unsigned variant = (sweep == 2) ? n : sweep;
    int unsigned x = (sweep == 2) ? n % 4 : 2 * sweep;
    int error_beat = (sweep == 2) ? error_beats[n%3] : error_beats[2*sweep];
    if (kind == RACE_ABORT) begin
      longint unsigned abort_issue;
      race_round(kind, variant, latency, stall, -1, 0, result);
      abort_issue = result.failing_start - result.base + x - p_offset;
      race_round(kind, variant, latency, stall, -1, abort_issue, result);
      if (result.abort_offset != x) begin
        p_offset += result.abort_offset - int'(x);
        abort_issue = result.failing_start - result.base + x - p_offset;
        race_round(kind, variant, latency, stall, -1, abort_issue, result);
      end
      require(result.abort_offset == x, $sformatf("abort written at start + %0d, not start + %0d",
                                                  result.abort_offset, x));
      require(result.status == RSY_DD_ST_ABORTED, $sformatf(
              "abort at start + %0d left status %0d", x, result.status));
    end else begin
      race_round(kind, variant, latency, stall, error_beat, 0, result);
    end
    race_count(kind, result);
  end

  // every gap from the shortest on over the span
  for (int unsigned gap = 0; gap < RACE_GAP_MAX; gap++)
  if (race_hits[kind][gap] > 0) begin
    if (gap < lowest) lowest = gap;
    highest = gap;
  end
  for (int unsigned gap = lowest; gap <= lowest + RACE_SPAN && gap < RACE_GAP_MAX; gap++)
  if (race_hits[kind][gap] == 0) begin
    if (missing++ < 4)
      fail($sformatf("start_race %0s: no round with the starts %0d cycles apart",
                     race_names[kind], gap));
  end
  $display("START_RACE %0s %0s rounds %0d gaps %0d to %0d, %0d of %0d from the shortest missing",
           race_names[kind], build_name, race_rounds[kind], lowest, highest, missing,
           RACE_SPAN + 1);
endtask

task automatic test_start_race();
  for (int unsigned kind = 0; kind < RACE_KINDS; kind++) race_kind(kind);
endtask


// register sampling

typedef struct {
  bit [15:0] address;
  string name;
  int unsigned delay;
  bit [31:0] mask;
} sampled_t;

// One run from reset: one job, and a read of the register issued read_at cycles after ENABLE.
// Gives the record B's cycle and the read's first access cycle, both from ENABLE.
task automatic sample_round(bit [15:0] address, longint unsigned read_at, output longint unsigned b_at,
                            output longint unsigned access_at, output bit [31:0] value);
  rsy_dd_job job;
  longint unsigned base;
  ctl_restart(0, 20);
  host.write_ok(RSY_DD_REG_IRQ_ENABLE, 0);
  job = random_job("sampled", shape(LOG2R + 1, 0, LOG2R, 2 * BEAT_SAMPLES, 0, 1));
  host.post_descriptor(job);
  host.enable(1);
  base = cycles;
  access_at = 0;
  if (read_at != 0) begin
    wait_cycles_until(base + read_at);
    host.read_ok(address, value);
    #1;
    access_at = ctl_apb_cycle - 1 - base;
  end
  host.wait_completion(job);
  b_at = job.record_b - base;
endtask

// the completion B placed from 5 cycles before a read's first access cycle to 2 after, for a
// counter, a STATUS bit, an IRQ_STATUS bit and DESC_HEAD
task automatic test_reg_sample();
  sampled_t registers[4] = '{
      '{RSY_DD_REG_JOBS, "JOBS", 3, 32'hffff_ffff},
      '{RSY_DD_REG_IRQ_STATUS, "IRQ_STATUS.DONE", 3, 32'h1 << RSY_DD_IRQ_DONE},
      '{RSY_DD_REG_STATUS, "STATUS.BUSY", 3, 32'h1 << RSY_DD_STS_BUSY},
      '{RSY_DD_REG_DESC_HEAD, "DESC_HEAD", 2, 32'hffff}};
  longint unsigned b_free;
  longint unsigned unused;
  longint unsigned lead;
  bit [31:0] value;
  int unsigned rounds = 0;

  // the B with no read, then a read placed far ahead of it to time the APB path
  sample_round(RSY_DD_REG_ID, 0, b_free, unused, value);
  sample_round(RSY_DD_REG_ID, 40, unused, lead, value);
  lead -= 40;
  foreach (registers[n])
  for (int offset = -5; offset <= 2; offset++) begin
    longint unsigned b_at;
    longint unsigned access_at;
    bit shown;
    bit expected;
    sample_round(registers[n].address, b_free - longint'(offset) - lead, b_at, access_at, value);
    rounds++;
    require(b_at == b_free, $sformatf("%0s: the B moved from %0d to %0d", registers[n].name,
                                      b_free, b_at));
    case (n)
      0: shown = value == 1;
      1: shown = value[RSY_DD_IRQ_DONE];
      2: shown = !value[RSY_DD_STS_BUSY];
      default: shown = value[15:0] == 1;
    endcase
    expected = b_at + registers[n].delay <= access_at;
    if (host.verbose > 0)
      $display("%0s: B at access + %0d, read 0x%0h", registers[n].name,
               int'(b_at) - int'(access_at), value);
    require(shown == expected, $sformatf(
            "%0s: B %0d cycles after the first access cycle, read 0x%0h, %0s expected",
            registers[n].name, int'(b_at) - int'(access_at), value,
            expected ? "the completion" : "the state before it"));
    require(int'(b_at) - int'(access_at) == offset, $sformatf(
            "%0s: the B fell %0d cycles after the first access cycle, not %0d", registers[n].name,
            int'(b_at) - int'(access_at), offset));
  end
  $display("REG_SAMPLE %0s %0d rounds, B from 5 cycles before the first access cycle to 2 after",
           build_name, rounds);
endtask

// DESC_TAIL written back

// One run from reset: a long job A and a short job B posted behind it, and DESC_TAIL written back
// to A's index with PREADY at tail_at cycles after ENABLE (none at 0), or behind A when behind is
// set. After A completes the tail posts B again. Gives B's first descriptor AR offer, B's start
// and the tail write's PREADY cycle, all from ENABLE.
task automatic tail_round(longint unsigned tail_at, bit behind, output longint unsigned desc_at,
                          output longint unsigned start_at, output longint unsigned p_at,
                          output bit ran_before);
  rsy_dd_job first;
  rsy_dd_job second;
  longint unsigned base;
  bit [31:0] value;
  ctl_restart(0, 24);
  host.write_ok(RSY_DD_REG_IRQ_ENABLE, 0);
  first = random_job("A", shape(LOG2R + 1, 0, LOG2R, 4 * BEAT_SAMPLES, 0, 1));
  second = random_job("B", shape(LOG2R + 1, 1, 2, 2 * BEAT_SAMPLES, 1, 1));
  host.post_descriptor(first, 0);
  host.post_descriptor(second, 0);
  host.ring_doorbell();
  host.enable(1);
  base = cycles;
  p_at = 0;
  if (tail_at != 0) begin
    longint unsigned p;
    bit slverr;
    wait_cycles_until(base + tail_at);
    ctl_write(RSY_DD_REG_DESC_TAIL, behind ? 0 : 1, p, slverr);
    p_at = p - base;
    require(!slverr, "the DESC_TAIL write returned PSLVERR");
  end
  host.wait_completion(first);
  require(first.status == RSY_DD_ST_OK, "A did not complete OK");
  host.idle(300);
  ran_before = second.record_offered;
  desc_at = (ctl_desc_accepts.size() > 1) ? ctl_desc_accepts[1] - base : 0;
  if (tail_at != 0) begin
    host.read_ok(RSY_DD_REG_DESC_HEAD, value);
    require(value[15:0] == (ran_before ? 2 : 1), $sformatf(
            "DESC_HEAD %0d after the tail moved back, B %0s", value[15:0],
            ran_before ? "ran" : "withdrawn"));
    host.read_expect(RSY_DD_REG_DESC_TAIL, behind ? 0 : 1, "DESC_TAIL written back");
    if (!ran_before) begin
      longint unsigned accepts = ctl_desc_accepts.size();
      require(second.row_bursts == 0, "the withdrawn job read rows");
      require(host.memory.read32(second.slot) == second.words[31:0],
              "a completion record was written over the withdrawn slot");
      host.ring_doorbell();
      host.wait_completion(second);
      require(ctl_desc_accepts.size() > accepts, "B was not read again once posted again");
    end else if (host.rung_tail != 2) begin
      host.ring_doorbell();
    end
  end
  host.wait_all();
  host.final_checks();
  start_at = start_of(second) - base;
endtask

task automatic test_tail_back();
  longint unsigned desc_free;
  longint unsigned start_free;
  longint unsigned unused;
  longint unsigned lead;
  longint unsigned targets[$];
  int unsigned ran = 0;
  int unsigned withdrawn = 0;
  bit ran_before;

  tail_round(0, 0, desc_free, start_free, unused, ran_before);
  require(desc_free != 0 && ran_before, "B was not fetched and run in the free run");
  tail_round(4, 0, unused, unused, lead, ran_before);
  lead -= 4;

  // around B's descriptor AR, and around its start
  for (int offset = -6; offset <= 6; offset++) targets.push_back(desc_free + longint'(offset));
  for (int offset = -6; offset <= 4; offset++) targets.push_back(start_free + longint'(offset));
  foreach (targets[n]) begin
    longint unsigned desc_at;
    longint unsigned start_at;
    longint unsigned p_at;
    tail_round(targets[n] - lead, 0, desc_at, start_at, p_at, ran_before);
    require(p_at == targets[n], $sformatf("tail write PREADY at %0d, not %0d", p_at, targets[n]));
    require(desc_at == 0 || desc_at == desc_free, $sformatf(
            "B's descriptor AR at %0d, %0d in the free run", desc_at, desc_free));
    require(desc_at == 0 || desc_at <= p_at + 2, $sformatf(
            "B's descriptor AR first offered %0d cycles after the tail's PREADY",
            desc_at - p_at));
    require(ran_before == (start_free <= p_at + 1), $sformatf(
            "tail written back with PREADY %0d cycles before B's start: B %0s", int'(start_free)
            - int'(p_at), ran_before ? "ran" : "was withdrawn"));
    if (ran_before) ran++;
    else withdrawn++;
  end

  // behind the fetch pointer while A runs
  tail_round(desc_free + 40 - lead, 1, unused, unused, unused, ran_before);
  require(!ran_before, "B ran with the tail behind the fetch pointer");
  $display("TAIL_BACK %0s %0d rounds: B's descriptor AR at %0d, start at %0d, %0d withdrawn, %0d ran",
           build_name, targets.size(), desc_free, start_free, withdrawn, ran);
  require(ran > 0 && withdrawn > 0, "the sweep did not cross B's start");
endtask

// stopped jobs at the ports

localparam int unsigned DRAIN_READ = 0;
localparam int unsigned DRAIN_WRITE = 1;
localparam int unsigned DRAIN_ABORT = 2;
localparam int unsigned DRAIN_TABLE = 3;
localparam int unsigned DRAIN_KINDS = 4;
localparam int unsigned DRAIN_HOLD_AW = 0;
localparam int unsigned DRAIN_HOLD_B = 1;
localparam int unsigned DRAIN_HOLD_SLOW = 2;
localparam int unsigned DRAIN_LIMIT = (RSY_DD_R == 16) ? 32 : 64;
localparam int unsigned DRAIN_QUIET = 64;
localparam int unsigned DRAIN_NEAR = 8;
localparam bit [15:0] DRAIN_FILL = 16'h5aa5;

typedef struct {
  int unsigned kind;
  int unsigned hold;
  int unsigned variant;
  int unsigned stall;
  int unsigned when;
  int unsigned latency;
  bit [1:0] resp;
  int error_beat;
  bit short_job;
  int unsigned aw_percent;
} drain_setup_t;

typedef struct {
  bit waiting;
  bit late;
  bit output_first;
  bit whole;
  bit near;
  longint unsigned x_offset;
} drain_result_t;

string drain_names[DRAIN_KINDS] = '{"read error", "write error", "abort", "table error"};

// what the ports show of the stopped job, up to its record's first offer
rsy_dd_tb_pkg::rsy_dd_job drain_job = null;
longint unsigned drain_x;
longint unsigned drain_event;
bit drain_from_table;
longint unsigned drain_last_r;
longint unsigned drain_last_b;
longint unsigned drain_record;
longint unsigned drain_aw_firsts[$];
longint unsigned drain_ar_firsts[$];
bit drain_blocked;
longint unsigned drain_hold_from;
longint unsigned drain_hold_to;
bit drain_waiting;
bit drain_aw_wait_q = 0;
bit drain_ar_wait_q = 0;
longint unsigned drain_table_open[$];
bit drain_write_record[$];

function automatic void drain_begin(rsy_dd_job job);
  drain_job = job;
  drain_x = 0;
  drain_event = 0;
  drain_from_table = 0;
  drain_last_r = 0;
  drain_last_b = 0;
  drain_record = 0;
  drain_aw_firsts.delete();
  drain_ar_firsts.delete();
  drain_blocked = 0;
  drain_hold_from = 0;
  drain_hold_to = 0;
  drain_waiting = 0;
  drain_table_open.delete();
  drain_write_record.delete();
endfunction

function automatic void drain_stop(longint unsigned cycle, int unsigned after, bit on_table);
  if (drain_x != 0 && drain_x <= cycle + after) return;
  drain_x = cycle + after;
  drain_event = cycle;
  drain_from_table = on_table;
endfunction

always @(posedge clk) begin
  automatic bit table_beat = 0;
  automatic bit record_b = 0;
  if (in_reset || drain_job == null) begin
    drain_aw_wait_q = 0;
    drain_ar_wait_q = 0;
    drain_table_open.delete();
    drain_write_record.delete();
  end else if (drain_record == 0) begin
    // table beats return in AR order, and write responses in AW order
    if (axi_rvalid === 1'b1 && axi_rready === 1'b1 && axi_rid == RSY_DD_TABLE_ID
        && drain_table_open.size() > 0) begin
      table_beat = drain_job.holds_table_read(drain_table_open[0], 1);
      if (axi_rlast === 1'b1) void'(drain_table_open.pop_front());
    end
    if (axi_arvalid === 1'b1 && axi_arready === 1'b1 && axi_arid == RSY_DD_TABLE_ID)
      drain_table_open.push_back(axi_araddr);
    if (axi_bvalid === 1'b1 && axi_bready === 1'b1 && drain_write_record.size() > 0)
      record_b = drain_write_record.pop_front();
    if (axi_awvalid === 1'b1 && axi_awready === 1'b1)
      drain_write_record.push_back(axi_awaddr == drain_job.slot);

    // first offers
    if (axi_arvalid === 1'b1 && !drain_ar_wait_q && (axi_arid < RSY_DD_RD_TAGS
        || axi_arid == RSY_DD_TABLE_ID && drain_job.holds_table_read(axi_araddr, axi_arlen + 1)))
      drain_ar_firsts.push_back(cycles);
    if (axi_awvalid === 1'b1 && !drain_aw_wait_q) begin
      if (axi_awaddr == drain_job.slot) drain_record = cycles;
      else drain_aw_firsts.push_back(cycles);
    end

    // last beat and B of the job, and its stop events
    if (axi_rvalid === 1'b1 && axi_rready === 1'b1 && (axi_rid < RSY_DD_RD_TAGS || table_beat)) begin
      drain_last_r = cycles;
      if (axi_rresp != RSY_DD_RESP_OKAY) drain_stop(cycles, 3, table_beat);
    end
    if (axi_bvalid === 1'b1 && axi_bready === 1'b1 && !record_b) begin
      drain_last_b = cycles;
      if (axi_bresp != RSY_DD_RESP_OKAY) drain_stop(cycles, 2, 0);
    end
    if (host_if.psel === 1'b1 && host_if.penable === 1'b1 && host_if.pready === 1'b1
        && host_if.pwrite === 1'b1 && host_if.paddr[15:2] == RSY_DD_REG_CTRL[15:2]
        && host_if.pwdata[RSY_DD_CTRL_ABORT])
      drain_stop(cycles, 3, 0);

    // output held back in the cycle before the stop
    if (drain_x != 0 && cycles + 1 == drain_x) begin
      drain_blocked = axi_awvalid === 1'b1 && axi_awready !== 1'b1 && axi_awaddr != drain_job.slot
          || u_hbm.write_outstanding >= RSY_DD_WR_OUTSTANDING;
      drain_waiting = drain_blocked || drain_hold_from != 0 && drain_hold_from < drain_x
          && (drain_hold_to == 0 || drain_hold_to + DRAIN_QUIET > drain_x);
    end
  end
  drain_aw_wait_q = axi_awvalid === 1'b1 && axi_awready !== 1'b1;
  drain_ar_wait_q = axi_arvalid === 1'b1 && axi_arready !== 1'b1;
end

// The stop watch of the error tests expects the record in exactly the rule's cycle, which a job
// with output queued at its stop may pass by up to the drain bound. Here that watch is switched
// off for such a job once it has checked the AW at X, and the test checks the record itself.
always @(negedge clk) begin
  if (drain_job != null && drain_waiting && stop_known && stop_owner == drain_job
      && drain_x != 0 && cycles > drain_x)
    stop_known = 0;
end

// the failing job of a round, with many output rows of one or two beats
function automatic rsy_dd_job drain_failing(drain_setup_t setup);
  int unsigned c = setup.short_job ? C_MIN + 3 : (RSY_DD_R == 16) ? 10 : 9;
  int unsigned tout = (setup.variant % 2 == 0) ? BEAT_SAMPLES : 2 * BEAT_SAMPLES;
  int unsigned k = (setup.variant % 3 == 2) ? LOG2R - 1 : LOG2R;
  string name = $sformatf("%0s, %0s job, hold %0d, stall %0d, when %0d",
                          drain_names[setup.kind], setup.short_job ? "short" : "long",
                          setup.hold, setup.stall, setup.when);
  rsy_dd_desc_t desc;
  rsy_dd_job job;
  if (setup.short_job) tout = BEAT_SAMPLES;
  if (setup.kind == DRAIN_TABLE) begin
    int unsigned room = 8;
    int unsigned rows[][];
    int unsigned entries[];
    c = C_MAX;
    tout = BEAT_SAMPLES;
    desc = shape(c, 0, k, tout, setup.variant % 2, k);
    desc.len += room;
    desc.in_pitch = (longint'(desc.len) * (desc.narrow ? 1 : 2) + 63) / 64 * 64;
    desc.use_table = 1;
    // odd variants start the table 64 bytes before a block's end, so it takes one more burst
    if (setup.variant % 2 == 1)
      desc.table_base = host.allocate(2 * (64'd1 << c) + RSY_DD_BLOCK_BYTES, RSY_DD_BLOCK_BYTES,
                                      RSY_DD_BLOCK_BYTES - 64);
    entries = new[1 << c];
    foreach (entries[r]) entries[r] = rnd.range(0, room);
    random_rows(1 << c, desc.len, 0, desc.narrow ? 255 : 65535, rows);
    job = place(name, desc, rows, entries);
  end else begin
    desc = shape(c, 0, k, tout, setup.variant % 2, k);
    job = random_job(name, desc);
  end
  case (setup.kind)
    DRAIN_WRITE: job.allowed_status = 1 << RSY_DD_ST_WRITE_ERROR;
    DRAIN_ABORT: job.allowed_status = 1 << RSY_DD_ST_ABORTED;
    default: job.allowed_status = 1 << RSY_DD_ST_READ_ERROR;
  endcase
  return job;
endfunction

// the stop event, timed from the first output AW offer
task automatic drain_trigger(drain_setup_t setup, rsy_dd_job job);
  longint unsigned p;
  case (setup.kind)
    DRAIN_READ:
      u_hbm.inject_read_error(1, setup.resp, setup.error_beat, 0, RSY_DD_RD_TAGS - 1,
                              job.desc.in_base, job.desc.in_base + input_bytes(job.desc));
    DRAIN_WRITE:
      u_hbm.inject_write_error(1, setup.resp, job.desc.out_base,
                               job.desc.out_base + output_bytes(job.desc));
    DRAIN_ABORT: begin
      abort_now(p);
      host.enable(1);
    end
    default: ;
  endcase
endtask

// checks of the stopped job against the rule, from what the port watch saw
task automatic drain_check(rsy_dd_job job, output drain_result_t result);
  rsy_dd_burst_t bursts[$];
  longint unsigned low = 0;
  longint unsigned ar_limit;
  int unsigned beats = 0;
  int unsigned late_aw = 0;
  int unsigned late_ar = 0;
  bit exact;

  result.waiting = drain_waiting;
  result.late = 0;
  result.output_first = drain_aw_firsts.size() > 0 && drain_aw_firsts[0] < drain_event;
  result.whole = 0;
  result.near = 0;
  result.x_offset = (drain_aw_firsts.size() > 0 && drain_x > drain_aw_firsts[0])
      ? drain_x - drain_aw_firsts[0] : 0;
  if (drain_x == 0) begin
    fail($sformatf("%0s: no stop event seen at the ports", job.name));
    return;
  end
  if (drain_record == 0) begin
    fail($sformatf("%0s: no completion AW seen", job.name));
    return;
  end

  // nothing new from the stop on
  ar_limit = drain_x - drain_from_table;
  foreach (drain_aw_firsts[i])
  if (drain_aw_firsts[i] >= drain_x && late_aw++ == 0)
    fail($sformatf("%0s: output AW first offered in X + %0d", job.name,
                   int'(drain_aw_firsts[i] - drain_x)));
  foreach (drain_ar_firsts[i])
  if (drain_ar_firsts[i] > ar_limit && late_ar++ == 0)
    fail($sformatf("%0s: row or table AR first offered in X + %0d after a %0s stop", job.name,
                   int'(drain_ar_firsts[i] - drain_x), drain_from_table ? "table" : "port"));

  // every AW offered was taken and written whole
  foreach (job.out_bursts[i]) beats += job.out_bursts[i].beats;
  require(job.out_bursts.size() == drain_aw_firsts.size(), $sformatf(
          "%0s: %0d output AWs offered, %0d taken", job.name, drain_aw_firsts.size(),
          job.out_bursts.size()));
  require(job.out_beats == beats, $sformatf("%0s: %0d W beats for %0d output AW beats", job.name,
                                            job.out_beats, beats));

  // the record from the latest of X + 1, Er + 4 and Eb + 2
  for (int unsigned q = 0; q < job.model.groups_run(); q++) job.model.write_bursts(q, bursts);
  result.whole = drain_aw_firsts.size() >= bursts.size();
  if (!result.whole) low = drain_x + 1;
  if (drain_last_r != 0 && drain_last_r + 4 > low) low = drain_last_r + 4;
  if (drain_last_b != 0 && drain_last_b + 2 > low) low = drain_last_b + 2;
  exact = !drain_waiting || result.whole;
  result.near = drain_waiting && !result.whole && low <= drain_x + DRAIN_NEAR;
  result.late = drain_record > low;
  require(drain_record >= low && drain_record <= low + DRAIN_LIMIT, $sformatf(
          "%0s: record AW first offered %0d cycles after the rule's cycle %0d (X %0d, Er %0d, Eb %0d), bound %0d",
          job.name, int'(drain_record) - int'(low), low, drain_x, drain_last_r, drain_last_b,
          DRAIN_LIMIT));
  if (exact)
    require(drain_record == low, $sformatf(
            "%0s: record AW first offered in rule + %0d with no output waiting at the stop",
            job.name, int'(drain_record) - int'(low)));
  if (host.verbose > 0)
    $display("%0s: event %0d, X %0d, Er %0d, Eb %0d, record at rule + %0d, %0s, %0d of %0d AWs",
             job.name, drain_event, drain_x, drain_last_r, drain_last_b,
             int'(drain_record) - int'(low), drain_waiting ? "waiting" : "clear",
             drain_aw_firsts.size(), bursts.size());
endtask

// One run from reset: the failing job and a next job posted behind it. From the failing job's
// first output AW offer, AWREADY is held low or the B responses are held back for stall cycles,
// and the stop event is started when cycles later. A table error is armed on burst when of the
// job's table before the job is posted.
task automatic drain_round(drain_setup_t setup, output drain_result_t result);
  rsy_dd_job failing;
  rsy_dd_job next;
  bit released = 0;
  bit triggered = 0;

  restart_block(4);
  u_hbm.set_latency(setup.latency, setup.latency);
  u_hbm.set_r_stalls(0);
  u_hbm.set_ready(100, (setup.hold == DRAIN_HOLD_AW && setup.stall > 0) ? 0
                  : (setup.hold == DRAIN_HOLD_SLOW) ? setup.aw_percent : 100, 100);
  u_hbm.set_b_latency(1);
  host.setup_ring(3);
  failing = drain_failing(setup);
  next = race_next(setup.variant);
  host.fill(failing.desc.out_base, output_bytes(failing.desc), {DRAIN_FILL, DRAIN_FILL});
  host.fill(next.desc.out_base, output_bytes(next.desc), {DRAIN_FILL, DRAIN_FILL});
  if (setup.kind == DRAIN_READ && setup.short_job) begin
    rsy_dd_burst_t bursts[$];
    for (int unsigned q = 0; q < failing.model.groups(); q++) failing.model.read_bursts(q, bursts);
    u_hbm.inject_read_error(bursts.size(), setup.resp, bursts[0].beats - 1, 0,
                            RSY_DD_RD_TAGS - 1, failing.desc.in_base,
                            failing.desc.in_base + input_bytes(failing.desc));
  end
  if (setup.kind == DRAIN_TABLE)
    u_hbm.inject_read_error(setup.when, setup.resp, setup.error_beat, RSY_DD_TABLE_ID,
                            RSY_DD_TABLE_ID, failing.desc.table_base,
                            failing.desc.table_base + failing.table_bytes());
  drain_begin(failing);
  host.post_descriptor(failing, 0);
  host.post_descriptor(next, 0);
  host.ring_doorbell();

  fork
    begin
      longint unsigned limit = cycles + 40000;
      while (drain_aw_firsts.size() == 0 && cycles < limit) @(negedge clk);
      if (setup.stall > 0) drain_hold_from = cycles;
      if (setup.hold == DRAIN_HOLD_B) u_hbm.hold_responses(setup.stall);
      fork
        begin
          if (setup.kind != DRAIN_TABLE && !(setup.kind == DRAIN_READ && setup.short_job)) begin
            repeat (setup.when) @(negedge clk);
            drain_trigger(setup, failing);
          end
          triggered = 1;
        end
      join_none
      // the hold ends early once the record is offered, which only a slow AW channel allows
      for (int unsigned n = 0; n < setup.stall && drain_record == 0; n++) @(negedge clk);
      u_hbm.set_ready(100, 100, 100);
      drain_hold_to = cycles;
      released = 1;
    end
  join_none

  host.enable(1);
  host.wait_completion(failing);
  while (!released || !triggered) @(posedge clk);
  host.wait_completion(next);
  host.final_checks();
  drain_check(failing, result);
  drain_job = null;
  void'(check_stopped_output(failing, DRAIN_FILL));
  require(next.status == RSY_DD_ST_OK, $sformatf("next job after %0s: status %0d", failing.name,
                                                 next.status));
endtask

// a sweep of stalls and event times for each kind, with counts of the rounds that had output
// waiting at the stop and of those whose record came after the rule's cycle
task automatic drain_sweep(drain_setup_t setups[$], string label);
  int unsigned rounds[DRAIN_KINDS];
  int unsigned waiting[DRAIN_KINDS];
  int unsigned late[DRAIN_KINDS];
  int unsigned early_output[DRAIN_KINDS];
  int unsigned near[DRAIN_KINDS];
  foreach (setups[n]) begin
    drain_result_t result;
    drain_round(setups[n], result);
    near[setups[n].kind] += result.near;
    rounds[setups[n].kind]++;
    waiting[setups[n].kind] += result.waiting;
    late[setups[n].kind] += result.late;
    early_output[setups[n].kind] += result.output_first;
  end
  $display("%0s %0s: %0d rounds by cycle %0d", label, build_name, setups.size(), cycles);
  for (int unsigned kind = 0; kind < DRAIN_KINDS; kind++)
  if (rounds[kind] > 0) begin
    $display("%0s %0s %0s: %0d rounds, %0d with output before the event, %0d waiting at the stop, %0d of them with the rule's cycle within 8 of X, %0d records after the rule's cycle",
             label, build_name, drain_names[kind], rounds[kind], early_output[kind],
             waiting[kind], near[kind], late[kind]);
    require(waiting[kind] > 0 && early_output[kind] > 0, $sformatf(
            "%0s: no round had output waiting at the stop or offered before the event",
            drain_names[kind]));
  end
endtask

task automatic test_stop_drain();
  drain_setup_t setups[$];
  int unsigned stalls[] = '{0, 4, 12, 24, 40, 64, 100, 160};
  int unsigned whens[] = '{2, 30};
  for (int unsigned kind = 0; kind < DRAIN_TABLE; kind++) begin
    foreach (stalls[s])
    foreach (whens[w]) begin
      drain_setup_t setup;
      setup.kind = kind;
      setup.hold = DRAIN_HOLD_AW;
      setup.variant = s + w;
      setup.stall = stalls[s];
      setup.when = whens[w] + ((kind == DRAIN_ABORT) ? s : 0);
      setup.latency = 16;
      setup.resp = (s % 2) ? DECERR : SLVERR;
      setup.error_beat = 0;
      setups.push_back(setup);
    end
    // the write limit reached with the B responses held
    foreach (stalls[s])
    if (stalls[s] >= 24) begin
      drain_setup_t setup;
      setup.kind = kind;
      setup.hold = DRAIN_HOLD_B;
      setup.variant = s;
      setup.stall = 3 * stalls[s];
      setup.when = (kind == DRAIN_WRITE) ? 1 : stalls[s];
      setup.latency = 16;
      setup.resp = SLVERR;
      setup.error_beat = 0;
      setups.push_back(setup);
    end
  end
  drain_sweep(setups, "STOP_DRAIN");
  drain_short_sweep();
endtask

// A short job whose reads have all returned while its output waits, so that X + 1 is the latest
// term of the rule. A first round with a long hold finds the stop against the first output AW
// offer, then the hold is released from 40 cycles before the stop to 8 after it.
task automatic drain_short_sweep();
  drain_setup_t setups[$];
  int offsets[] = '{-40, -32, -24, -16, -12, -8, -6, -4, -3, -2, -1, 0, 2, 4, 8};
  for (int unsigned kind = 0; kind < DRAIN_TABLE; kind++) begin
    drain_setup_t setup;
    drain_result_t result;
    setup.kind = kind;
    setup.hold = DRAIN_HOLD_AW;
    setup.variant = 0;
    setup.stall = 2000;
    setup.when = (kind == DRAIN_WRITE) ? 1 : (kind == DRAIN_ABORT) ? 400 : 150;
    setup.latency = 300;
    setup.resp = SLVERR;
    setup.error_beat = 0;
    setup.short_job = 1;
    if (kind != DRAIN_WRITE) begin
      drain_round(setup, result);
      require(result.x_offset > 40, $sformatf("%0s: stop %0d cycles after the first output AW",
                                               drain_names[kind], result.x_offset));
      if (result.x_offset <= 40) continue;
    end
    // a write error comes with the first B after the release
    foreach (offsets[n]) begin
      setup.variant = n;
      setup.resp = (n % 2) ? DECERR : SLVERR;
      if (kind == DRAIN_WRITE) setup.stall = 120 + 4 * n;
      else setup.stall = int'(result.x_offset) + offsets[n];
      setups.push_back(setup);
    end
  end
  drain_sweep(setups, "STOP_DRAIN_SHORT");
endtask

task automatic test_stop_table();
  drain_setup_t setups[$];
  int unsigned stalls[] = '{0, 48, 0, 0};
  int unsigned latencies[] = '{8, 40};
  int unsigned blocks = (64'd2 << C_MAX) / RSY_DD_BLOCK_BYTES;
  int unsigned bursts[] = '{2, blocks / 4 + 1, blocks / 2 + 1, blocks};
  for (int unsigned variant = 0; variant < 2; variant++)
  foreach (latencies[l])
  foreach (stalls[s])
  foreach (bursts[b]) begin
    int unsigned burst = bursts[b] + ((b == bursts.size() - 1) ? variant : 0);
    drain_setup_t setup;
    setup.kind = DRAIN_TABLE;
    // the last two stalls give an AW channel ready in 10 or 30 percent of cycles instead
    setup.hold = (s < 2) ? DRAIN_HOLD_AW : DRAIN_HOLD_SLOW;
    setup.aw_percent = (s == 2) ? 10 : 30;
    setup.variant = variant;
    setup.stall = (s < 2) ? stalls[s] : 100000;
    setup.when = burst;
    setup.latency = latencies[l];
    setup.resp = (burst % 2) ? DECERR : SLVERR;
    setup.error_beat = (s % 2) ? -1 : 0;
    setups.push_back(setup);
  end
  drain_sweep(setups, "STOP_TABLE");
endtask
`endif

// throughput over output pitches

localparam int unsigned PITCH_RESIDUES = RSY_DD_BLOCK_BYTES / 64;
localparam int unsigned PITCH_TOUT = 4096;
localparam int unsigned PITCH_ROOM = 64;
localparam int unsigned PITCH_SHIFT = 4;
localparam real PITCH_TARGET = 0.90;

// One job of the Performance shape per residue of OUT_PITCH modulo 512 bytes, each alone, on
// input rows shared by every residue of the row width.
task automatic pitch_sweep(bit narrow);
  int unsigned stalls = narrow ? 25 : 0;
  int unsigned rows[][];
  rsy_dd_desc_t desc = shape(8, 0, LOG2R, PITCH_TOUT, narrow, PITCH_SHIFT);
  longint unsigned in_base;
  longint unsigned wait_before;
  longint unsigned wait_after;

  desc.len += PITCH_ROOM;
  desc.in_pitch = (longint'(desc.len) * (narrow ? 1 : 2) + 63) / 64 * 64;
  random_rows(256, desc.len, 0, narrow ? 255 : 65535, rows);
  in_base = host.allocate(256 * desc.in_pitch);
  host.write_rows(in_base, desc.in_pitch, rows, narrow);

  target_memory(stalls);
  u_hbm.set_b_latency(60, 20);

  for (int unsigned n = 0; n < PITCH_RESIDUES; n++) begin
    int unsigned residue = 64 * n;
    string name = $sformatf("%0d-bit rows, OUT_PITCH %0d mod 512", narrow ? 8 : 16, residue);
    rsy_dd_job job;
    real rate;
    desc.tag = rnd.next();
    desc.in_base = in_base;
    desc.out_pitch = 2 * PITCH_TOUT + residue;
    desc.out_base = host.allocate(256 * desc.out_pitch, 4096, 64 * rnd.range(0, 63));
    job = host.new_job(name, desc, rows, no_entries);
    require(job.model.rule == 0, $sformatf("%0s breaks rule %0d", name, job.model.rule));

    watchdog_limit = cycles + 400000;
    host.read64(RSY_DD_REG_WAIT_OUT_LO, wait_before);
    host.post_descriptor(job);
    host.wait_all();
    host.read64(RSY_DD_REG_WAIT_OUT_LO, wait_after);
    require(job.status == RSY_DD_ST_OK && job.row_read_seen && job.output_b_seen, $sformatf(
            "%0s did not complete normally", name));
    rate = job.output_b_seen ? output_rate(job) : 0.0;
    $display("THROUGHPUT %0s %0s %0.3f samples per cycle, %0.4f of 2R (target %0.2f), OUT_PITCH %0d mod 512, %0d-bit rows, %0d%% R stalls, %0d cycles, %0d waiting for the output",
             test_name, build_name, rate, rate / (2 * ROWS), PITCH_TARGET, residue,
             narrow ? 8 : 16, stalls, job.last_output_b - job.first_row_offer + 1,
             wait_after - wait_before);
    require(rate >= PITCH_TARGET * 2 * ROWS, $sformatf(
            "%0s: %0.4f of 2R is below %0.2f", name, rate / (2 * ROWS), PITCH_TARGET));
  end
endtask

task automatic test_throughput_pitch();
  host.poll_cycles = 256;
  start_engine(2);
  pitch_sweep(0);
  pitch_sweep(1);
  finish_jobs();
endtask

task automatic run_timing_tests(input string name, output bit handled);
  handled = 1;
  case (name)
`ifndef RSY_NETLIST
    "start_race": test_start_race();
    "reg_sample": test_reg_sample();
    "tail_back": test_tail_back();
    "stop_drain": test_stop_drain();
    "stop_table": test_stop_table();
`endif
    "throughput_pitch": test_throughput_pitch();
    default: handled = 0;
  endcase
endtask

// start, stop and register timing tests, included in the body of rsy_dd_tb after
// rsy_dd_reg_tests.svh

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
`endif

task automatic run_timing_tests(input string name, output bit handled);
  handled = 1;
  case (name)
`ifndef RSY_NETLIST
    "start_race": test_start_race();
    "reg_sample": test_reg_sample();
    "tail_back": test_tail_back();
`endif
    default: handled = 0;
  endcase
endtask

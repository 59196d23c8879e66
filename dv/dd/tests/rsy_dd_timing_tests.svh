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

`endif

task automatic run_timing_tests(input string name, output bit handled);
  handled = 1;
  case (name)
`ifndef RSY_NETLIST
    "start_race": test_start_race();
`endif
    default: handled = 0;
  endcase
endtask

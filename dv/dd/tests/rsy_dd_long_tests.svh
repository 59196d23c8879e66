// long tests, included in the body of rsy_dd_tb by rsy_dd_error_tests.svh

localparam int unsigned LONG_CHUNK = 4096;

// input sample t of row r, from a hash so that the test keeps no copy of the rows. A quarter of
// every 16K samples spans the full range, where sums saturate, and the rest is narrower.
function automatic int unsigned long_sample(int unsigned row, int unsigned t, bit [31:0] key);
  bit [31:0] x = (t * 32'h9e37_79b1) ^ (row * 32'h85eb_ca77) ^ key;
  x ^= x >> 15;
  x *= 32'h2c1b_3c6d;
  x ^= x >> 12;
  x *= 32'h297a_2d39;
  x ^= x >> 15;
  return x[15:0] >> t[13:12];
endfunction

// input is written into the memory lines a stretch ahead of the furthest row read and dropped
// once its outputs are checked, so that the memory holds only a window of the rows. A row read
// past the written stretch fails the test rather than reading zeros.
localparam int unsigned LONG_AHEAD = 32768;

bit long_watch = 0;
rsy_dd_desc_t long_desc;
longint unsigned long_read_end = 0;
int unsigned long_written = 0;
int unsigned long_dropped = 0;

always @(posedge clk) begin
  if (!in_reset && long_watch && axi_arvalid === 1'b1 && axi_arready === 1'b1
      && axi_arid < RSY_DD_RD_TAGS && axi_araddr >= long_desc.in_base
      && axi_araddr < long_desc.in_base + ROWS * long_desc.in_pitch) begin
    automatic longint unsigned offset = (axi_araddr - long_desc.in_base) % long_desc.in_pitch;
    automatic longint unsigned last = offset + (axi_arlen + 1) * DD_BEAT;
    if (last > long_read_end) long_read_end = last;
    if (last > 2 * longint'(long_written) || offset < 2 * longint'(long_dropped))
      fail($sformatf("row read 0x%0h of %0d beats lies outside the input written, samples %0d to %0d",
                     axi_araddr, axi_arlen + 1, long_dropped, long_written));
  end
end

// samples up to upto of every row, 32 a line
function automatic void long_write(bit [31:0] key, int unsigned upto);
  if (upto > long_desc.len) upto = long_desc.len;
  for (int unsigned row = 0; row < ROWS; row++) begin
    longint unsigned first_line = (long_desc.in_base + longint'(row) * long_desc.in_pitch) >> 6;
    for (int unsigned line_index = long_written / 32; line_index < upto / 32; line_index++) begin
      bit [511:0] line;
      for (int unsigned n = 0; n < 32; n++)
      line[16*n+:16] = long_sample(row, 32 * line_index + n, key);
      host.memory.lines[first_line+line_index] = line;
    end
  end
  if (upto > long_written) long_written = upto / 32 * 32;
endfunction

function automatic void long_drop(int unsigned below);
  for (int unsigned row = 0; row < ROWS; row++) begin
    longint unsigned first_line = (long_desc.in_base + longint'(row) * long_desc.in_pitch) >> 6;
    for (int unsigned line_index = long_dropped / 32; line_index < below / 32; line_index++)
    host.memory.lines.delete(first_line + line_index);
  end
  if (below > long_dropped) long_dropped = below / 32 * 32;
endfunction

// output beats answered OKAY, by beat address
bit long_answered[longint unsigned];
int unsigned long_scanned = 0;

function automatic void long_scan(rsy_dd_job job);
  while (long_scanned < job.out_resps.size()) begin
    rsy_dd_burst_t burst = job.out_bursts[long_scanned];
    if (job.out_resps[long_scanned] == RSY_DD_RESP_OKAY)
      for (int unsigned beat = 0; beat < burst.beats; beat++)
      long_answered[burst.address/DD_BEAT+beat] = 1;
    long_scanned++;
  end
endfunction

function automatic bit long_chunk_answered(rsy_dd_job job, int unsigned t0, int unsigned width);
  for (int unsigned row = 0; row < job.model.channels(); row++) begin
    longint unsigned first = job.model.output_row_address(row) + 2 * longint'(t0);
    for (longint unsigned beat = first / DD_BEAT; beat < (first + 2 * width) / DD_BEAT; beat++)
    if (!long_answered.exists(beat)) return 0;
  end
  return 1;
endfunction

// output times t0 .. t0 + width - 1 of every row against the model of the same pass over those
// times alone, which is exact because each output sample depends on its own window only. The
// checked lines leave the memory to bound its size.
function automatic longint unsigned long_chunk_check(rsy_dd_job job, int unsigned t0,
                                                     int unsigned width, bit [31:0] key,
                                                     ref int unsigned wrong);
  rsy_dd_desc_t desc = job.desc;
  rsy_dd_ref_job model;
  int unsigned rows[][];
  desc.tout = width;
  desc.len = width + (1 << desc.k) - 1;
  model = new(desc);
  if (model.rule != 0) begin
    fail($sformatf("chunk at %0d breaks rule %0d", t0, model.rule));
    wrong++;
    return 0;
  end
  rows = new[model.channels()];
  foreach (rows[r]) begin
    rows[r] = new[desc.len];
    foreach (rows[r, t]) rows[r][t] = long_sample(r, t0 + t, key);
  end
  model.compute(rows);
  for (int unsigned row = 0; row < model.channels(); row++) begin
    longint unsigned first = job.model.output_row_address(row) + 2 * longint'(t0);
    for (int unsigned t = 0; t < width; t++) begin
      bit [15:0] seen = host.memory.read16(first + 2 * t);
      if (seen != model.out[row][t] && wrong++ < 4)
        fail($sformatf("%0s: output row %0d time %0d holds %0d, expected %0d", job.name, row,
                       t0 + t, seen, model.out[row][t]));
    end
    for (longint unsigned line = first >> 6; line < (first + 2 * width + 63) >> 6; line++)
    host.memory.lines.delete(line);
    for (longint unsigned beat = first / DD_BEAT; beat < (first + 2 * width) / DD_BEAT; beat++)
    long_answered.delete(beat);
  end
  return model.saturated();
endfunction

// one pass at the build's largest L and the largest T_out that rule 10 leaves, over R channels
// with k = log2 R, so that one super-group writes every output row whole
task automatic test_largest_job();
  int unsigned length = 1 << RSY_DD_LEN_LOG2_MAX;
  rsy_dd_desc_t desc = shape(LOG2R, 0, LOG2R, length - BEAT_SAMPLES, 0, LOG2R - 1);
  rsy_dd_desc_t over;
  rsy_dd_job job;
  bit [31:0] key = rnd.next();
  bit [31:0] value;
  int unsigned chunks;
  int unsigned checked = 0;
  int unsigned wrong = 0;
  longint unsigned saturated = 0;
  longint unsigned started;
  longint unsigned span;
  int unsigned expected_rows[bit [47:0]];
  int unsigned expected_out[bit [47:0]];
  int unsigned seen_out[bit [47:0]];
  bit [31:0] record[16];

  desc.len = length;
  desc.in_pitch = 2 * longint'(length);
  require(rsy_dd_first_rule(desc) == 0, $sformatf("the largest job breaks rule %0d",
                                                  rsy_dd_first_rule(desc)));
  over = desc;
  over.tout += BEAT_SAMPLES;
  require(rsy_dd_first_rule(over) == 10, "T_out one beat longer does not break rule 10");
  over = desc;
  over.len++;
  over.in_pitch += 64;
  require(rsy_dd_first_rule(over) == 9, "L one longer does not break rule 9");
  chunks = (desc.tout + LONG_CHUNK - 1) / LONG_CHUNK;

  target_memory(10);
  u_hbm.set_ready(90, 90, 90);
  u_hbm.set_b_latency(40);
  start_engine(2);
  desc.in_base = host.allocate(longint'(ROWS) * desc.in_pitch);
  desc.out_base = host.allocate(longint'(ROWS) * desc.out_pitch);
  long_desc = desc;
  long_read_end = 0;
  long_written = 0;
  long_dropped = 0;
  long_write(key, LONG_AHEAD);
  long_watch = 1;
  job = new("largest L and T_out", desc);
  $display("%0s: %0s, input written at cycle %0d", test_name, job.describe(), cycles);

  // the model is not computed whole, so beats are checked in memory instead of at the port
  monitor.check_data = 0;
  started = cycles;
  host.post_descriptor(job);
  while (!job.record_done) begin
    host.idle(1024);
    if (long_read_end / 2 + LONG_AHEAD > long_written) long_write(key, long_read_end / 2 + LONG_AHEAD);
    long_scan(job);
    while (checked < chunks) begin
      int unsigned t0 = checked * LONG_CHUNK;
      int unsigned width = (desc.tout - t0 < LONG_CHUNK) ? desc.tout - t0 : LONG_CHUNK;
      if (!long_chunk_answered(job, t0, width)) break;
      saturated += long_chunk_check(job, t0, width, key, wrong);
      checked++;
      if (t0 > LONG_CHUNK) long_drop(t0 - LONG_CHUNK);
    end
  end
  long_watch = 0;
  forever begin
    host.read_ok(RSY_DD_REG_DESC_HEAD, value);
    if (value[15:0] == host.head + 1) break;
    host.idle(64);
  end
  long_scan(job);
  while (checked < chunks) begin
    int unsigned t0 = checked * LONG_CHUNK;
    int unsigned width = (desc.tout - t0 < LONG_CHUNK) ? desc.tout - t0 : LONG_CHUNK;
    if (!long_chunk_answered(job, t0, width)) begin
      fail($sformatf("output times from %0d were not all written and answered OKAY", t0));
      break;
    end
    saturated += long_chunk_check(job, t0, width, key, wrong);
    checked++;
  end
  require(checked == chunks, $sformatf("%0d of %0d output chunks checked", checked, chunks));
  require(long_written == desc.len, $sformatf("input written up to sample %0d of %0d",
                                              long_written, desc.len));
  if (wrong > 4) fail($sformatf("%0d output samples wrong in all", wrong));

  // completion record
  for (int w = 0; w < 16; w++) record[w] = host.memory.read32(job.slot + 4 * w);
  require(record[RSY_DD_CW_STATUS][2:0] == RSY_DD_ST_OK
          && record[RSY_DD_CW_STATUS][RSY_DD_CW_DONE_BIT], $sformatf(
          "record word 0 is 0x%08h", record[RSY_DD_CW_STATUS]));
  require(record[RSY_DD_CW_TAG] == desc.tag, "record tag");
  require(record[RSY_DD_CW_SAMPLES] == ROWS * desc.tout && job.out_beats * DD_S == ROWS * desc.tout,
          $sformatf("record gives %0d samples, %0d beats seen, expected %0d",
                    record[RSY_DD_CW_SAMPLES], job.out_beats, ROWS * desc.tout));
  require(record[RSY_DD_CW_SATURATED] == saturated, $sformatf(
          "record gives %0d saturated samples, the model %0d", record[RSY_DD_CW_SATURATED],
          saturated));
  for (int w = 5; w < 16; w++) require(record[w] == 0, $sformatf("record word %0d is 0x%08h", w,
                                                                 record[w]));
  span = job.record_offer - job.first_row_offer;
  require(job.row_read_seen && job.record_offered && record[RSY_DD_CW_CYCLES] >= span
          && record[RSY_DD_CW_CYCLES] <= span + RECORD_LIMIT, $sformatf(
          "record gives %0d cycles, first row AR to record AW is %0d", record[RSY_DD_CW_CYCLES],
          span));

  // every read and write burst exactly once
  host.expected_reads(job, 1, expected_rows);
  host.compare_bursts(job, "row", job.row_reads, expected_rows, 1);
  host.expected_writes(job, 1, expected_out);
  foreach (job.out_bursts[i])
  seen_out[burst_key(job.out_bursts[i].address, job.out_bursts[i].beats)]++;
  host.compare_bursts(job, "output", seen_out, expected_out, 1);

  void'(host.pending.pop_front());
  host.head++;
  host.jobs++;
  host.out_samples += record[RSY_DD_CW_SAMPLES];
  host.sat_samples += record[RSY_DD_CW_SATURATED];
  host.final_checks();
  monitor.check_data = 1;
  $display("%0s: %0d output chunks checked, %0d saturated samples, %0d cycles from post to record B",
           test_name, checked, saturated, job.record_b - started);
  $display("LONG %0s %0s: %0d rows of %0d samples from rows of %0d, %0.3f of 2R", test_name,
           build_name, ROWS, desc.tout, desc.len,
           real'(ROWS) * desc.tout / real'(job.last_output_b - job.first_row_offer + 1) / (2 * ROWS));
endtask

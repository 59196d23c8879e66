// functional and performance tests, included in the body of rsy_dd_tb

localparam int unsigned ROWS = RSY_DD_R;
localparam int unsigned LOG2R = RSY_DD_LOG2R;
localparam int unsigned BEAT_SAMPLES = RSY_DD_BEAT_S16;
localparam int unsigned C_MIN = RSY_DD_C_LOG2_MIN;
localparam int unsigned C_MAX = RSY_DD_C_LOG2_MAX;
localparam string TAYLOR_MODEL = "dv/dd/models/rsy_dd_taylor.py";

int unsigned no_entries[];

// memory settings

// short latency with every kind of backpressure, for the functional tests
task automatic busy_memory();
  u_hbm.set_latency(20, 120);
  u_hbm.set_r_stalls(25);
  u_hbm.set_ready(80, 70, 70);
  u_hbm.set_b_latency(60);
endtask

// the latency of the performance target with every kind of backpressure
task automatic slow_memory();
  u_hbm.set_latency(200, 450);
  u_hbm.set_r_stalls(25);
  u_hbm.set_ready(80, 70, 70);
  u_hbm.set_b_latency(60);
endtask

// the conditions of the performance target: full latency, ready always, no B delay to speak of
task automatic target_memory(int unsigned r_stalls);
  u_hbm.set_latency(200, 450);
  u_hbm.set_r_stalls(r_stalls);
  u_hbm.set_ready(100, 100, 100);
  u_hbm.set_b_latency(4);
endtask

// descriptors and data

// the shortest rows and tightest pitches the rules allow
function automatic rsy_dd_desc_t shape(int unsigned c, int unsigned s, int unsigned k,
                                       int unsigned tout, bit narrow = 0,
                                       int unsigned shift = 0);
  rsy_dd_desc_t desc;
  desc = '{default: 0};
  desc.c = c;
  desc.s = s;
  desc.k = k;
  desc.tout = tout;
  desc.narrow = narrow;
  desc.shift = shift;
  desc.len = tout + ((1 << k) - 1) * (1 << s);
  desc.in_pitch = (longint'(desc.len) * (narrow ? 1 : 2) + 63) / 64 * 64;
  desc.out_pitch = (2 * longint'(tout) + 63) / 64 * 64;
  desc.tag = rnd.next();
  return desc;
endfunction

function automatic void random_rows(int unsigned count, int unsigned samples, int unsigned low,
                                    int unsigned high, ref int unsigned rows[][]);
  rows = new[count];
  foreach (rows[r]) begin
    rows[r] = new[samples];
    for (int unsigned t = 0; t < samples; t++) rows[r][t] = rnd.range(low, high);
  end
endfunction

// input, output and table placed in fresh memory, then the expected outcome
function automatic rsy_dd_job place(string name, rsy_dd_desc_t desc, ref int unsigned rows[][],
                                    ref int unsigned entries[],
                                    input longint unsigned in_offset = 0,
                                    longint unsigned out_offset = 0);
  longint unsigned channels = 64'd1 << desc.c;
  if (desc.in_base == 0) desc.in_base = host.allocate(channels * desc.in_pitch, 4096, in_offset);
  if (desc.out_base == 0)
    desc.out_base = host.allocate(channels * desc.out_pitch, 4096, out_offset);
  if (desc.use_table && desc.table_base == 0) desc.table_base = host.allocate(2 * channels, 512);
  host.write_rows(desc.in_base, desc.in_pitch, rows, desc.narrow);
  if (desc.use_table) host.write_table(desc.table_base, entries);
  return host.new_job(name, desc, rows, entries);
endfunction

// a job on random samples of the full width of its input
function automatic rsy_dd_job random_job(string name, rsy_dd_desc_t desc, int unsigned high = 0);
  int unsigned rows[][];
  if (high == 0) high = desc.narrow ? 255 : 65535;
  random_rows(1 << desc.c, desc.len, 0, high, rows);
  return place(name, desc, rows, no_entries);
endfunction

// the samples per row that a pass of k steps from level s needs for T_out outputs
function automatic int unsigned pass_length(int unsigned s, int unsigned k, int unsigned tout);
  return tout + ((1 << k) - 1) * (1 << s);
endfunction

// running

task automatic start_engine(int unsigned ring_log2 = 4, bit irq = 0);
  host.setup_ring(ring_log2);
  host.enable_irq(irq);
  host.enable(1);
endtask

task automatic post_all(ref rsy_dd_job jobs[$], input bit one_doorbell = 0);
  foreach (jobs[j]) host.post_descriptor(jobs[j], !one_doorbell);
  if (one_doorbell) host.ring_doorbell();
endtask

task automatic finish_jobs();
  host.wait_all();
  host.final_checks();
  require(host.jobs > 0, "no job was checked");
  $display("%0s: %0d jobs checked in %0d cycles, %0d row bursts, %0d output beats",
           test_name, host.jobs, cycles, monitor.row_bursts, monitor.out_w_beats);
  $display("memory: peak %0d row reads and %0d writes open", u_hbm.max_spectrum_outstanding,
           u_hbm.max_write_outstanding);
endtask

// the staircase delay of channel ch in trial d of the full tree of 2^levels channels
function automatic int unsigned tree_delay(int unsigned ch, int unsigned d, int unsigned levels);
  int unsigned delay = 0;
  int unsigned trial = d;
  for (int unsigned level = levels; level >= 1; level--) begin
    if (ch[level-1]) delay += (trial + 1) / 2;
    trial /= 2;
  end
  return delay;
endfunction

// files for the tree model: the filterbank of a chain and its final output
task automatic taylor_check(string name, ref int unsigned filterbank[][], input rsy_dd_job last,
                            int pulse_trial = -1, int pulse_time = -1);
  string path;
  int handle;
  int status;
  int unsigned samples[];
  void'($system({"mkdir -p ", out_dir}));
  path = $sformatf("%0s/%0s_%0s_%0d_%0s.tree", out_dir, test_name, build_name, seed, name);
  handle = $fopen(path, "w");
  if (handle == 0) begin
    fail($sformatf("cannot write %0s", path));
    return;
  end
  $fdisplay(handle, "rsy_dd_taylor 1");
  $fdisplay(handle, "channels %0d", filterbank.size());
  $fdisplay(handle, "length %0d", filterbank[0].size());
  $fdisplay(handle, "tout %0d", last.desc.tout);
  $fdisplay(handle, "filterbank");
  foreach (filterbank[r]) begin
    string line = "";
    for (int t = 0; t < filterbank[r].size(); t++)
    line = {line, $sformatf(" %0d", filterbank[r][t])};
    $fdisplay(handle, "%0s", line);
  end
  $fdisplay(handle, "output");
  for (int unsigned r = 0; r < last.model.channels(); r++) begin
    string line = "";
    host.read_samples(last.model.output_row_address(r), last.desc.tout, 0, samples);
    foreach (samples[t]) line = {line, $sformatf(" %0d", samples[t])};
    $fdisplay(handle, "%0s", line);
  end
  if (pulse_trial >= 0) $fdisplay(handle, "pulse %0d %0d", pulse_trial, pulse_time);
  $fclose(handle);
  $display("FLOATCHECK %0s %0s", path, TAYLOR_MODEL);
  status = $system({"python3 ", TAYLOR_MODEL, " ", path});
  require(status == 0, $sformatf("tree model check of %0s failed (status %0d)", name, status));
endtask

// a chain of passes with shift 0 from the filterbank to level log2 C. T_out of every pass is
// the next pass's need rounded up to a beat, so the last pass gives T_out samples of the full
// tree.
function automatic void chain_lengths(int unsigned steps[$], int unsigned tout,
                                      ref int unsigned touts[$], output int unsigned length);
  int unsigned level = 0;
  int unsigned need;
  foreach (steps[p]) level += steps[p];
  touts.delete();
  need = tout;
  for (int p = steps.size() - 1; p >= 0; p--) begin
    level -= steps[p];
    touts.push_front((need + BEAT_SAMPLES - 1) / BEAT_SAMPLES * BEAT_SAMPLES);
    need = touts[0] + ((1 << steps[p]) - 1) * (1 << level);
  end
  length = need;
endfunction

task automatic run_chain(string name, int unsigned steps[$], int unsigned tout,
                         ref int unsigned filterbank[][], output rsy_dd_job last);
  int unsigned touts[$];
  int unsigned length;
  int unsigned level = 0;
  int unsigned c = 0;
  int unsigned rows[][];
  rsy_dd_job jobs[$];
  rsy_dd_desc_t desc;

  foreach (steps[p]) c += steps[p];
  chain_lengths(steps, tout, touts, length);
  require(filterbank[0].size() == length, $sformatf(
          "%0s: filterbank of %0d samples, chain needs %0d", name, filterbank[0].size(), length));
  rows = filterbank;
  foreach (steps[p]) begin
    desc = shape(c, level, steps[p], touts[p], p == 0, 0);
    if (p > 0) begin
      desc.len = jobs[p-1].desc.tout;
      desc.in_base = jobs[p-1].desc.out_base;
      desc.in_pitch = jobs[p-1].desc.out_pitch;
    end
    if (p == 0) jobs.push_back(place($sformatf("%0s pass %0d", name, p), desc, rows, no_entries));
    else jobs.push_back(host.new_job($sformatf("%0s pass %0d", name, p), place_output(desc),
                                     jobs[p-1].model.out, no_entries));
    require(jobs[p].model.rule == 0, $sformatf("%0s pass %0d breaks rule %0d", name, p,
                                               jobs[p].model.rule));
    require(jobs[p].model.saturated() == 0, $sformatf("%0s pass %0d saturates", name, p));
    level += steps[p];
  end
  // each pass reads what the one before wrote, which the engine orders by itself
  post_all(jobs, 1);
  host.wait_all();
  last = jobs[jobs.size()-1];
endtask

function automatic rsy_dd_desc_t place_output(rsy_dd_desc_t desc);
  desc.out_base = host.allocate((64'd1 << desc.c) * desc.out_pitch);
  return desc;
endfunction

// tests

// every k and s at C = R, 2R and 4R
task automatic test_shapes();
  rsy_dd_job jobs[$];
  busy_memory();
  start_engine(4);
  for (int unsigned c = C_MIN; c <= C_MIN + 2; c++)
  for (int unsigned k = 1; k <= LOG2R; k++)
  for (int unsigned s = 0; s + k <= c; s++) begin
    rsy_dd_desc_t desc = shape(c, s, k, BEAT_SAMPLES * rnd.range(1, 2), rnd.percent(50),
                               rnd.range(0, 4));
    jobs.push_back(random_job($sformatf("c %0d s %0d k %0d", c, s, k), desc));
  end
  post_all(jobs);
  finish_jobs();
endtask

// the levels above those of shapes, each at the smallest C that holds it
task automatic test_levels();
  rsy_dd_job jobs[$];
  busy_memory();
  start_engine(4);
  for (int unsigned k = 1; k <= LOG2R; k++)
  for (int unsigned s = C_MIN + 3 - k; s + k <= C_MAX; s++)
  jobs.push_back(random_job($sformatf("s %0d k %0d", s, k),
                            shape(s + k, s, k, BEAT_SAMPLES, 1, rnd.range(0, k))));
  post_all(jobs);
  finish_jobs();
endtask

// C up to the build's largest, at the smallest T_out
task automatic test_channels();
  rsy_dd_job jobs[$];
  busy_memory();
  start_engine(4);
  for (int unsigned c = C_MIN + 3; c <= C_MAX; c++) begin
    int unsigned k = (c % LOG2R) + 1;
    int unsigned s = (c * 7) % (c - k + 1);
    while ((((1 << k) - 1) << s) > 512) s--;
    jobs.push_back(random_job($sformatf("c %0d s %0d k %0d", c, s, k),
                              shape(c, s, k, BEAT_SAMPLES, c % 2, 2)));
  end
  jobs.push_back(random_job("largest C, k = log2 R", shape(C_MAX, 0, LOG2R, BEAT_SAMPLES, 0, 4)));
  jobs.push_back(random_job("largest C, s 8", shape(C_MAX, 8, 1, BEAT_SAMPLES, 1, 0)));
  post_all(jobs);
  finish_jobs();
endtask

// 8- and 16-bit input at every k, over the full range of each
task automatic test_widths();
  rsy_dd_job jobs[$];
  busy_memory();
  start_engine(4);
  for (int unsigned k = 1; k <= LOG2R; k++)
  for (int narrow = 0; narrow < 2; narrow++) begin
    rsy_dd_desc_t desc = shape(C_MIN + 1, 1, k, 2 * BEAT_SAMPLES, narrow, narrow ? 0 : k);
    jobs.push_back(random_job($sformatf("k %0d %0s", k, narrow ? "narrow" : "wide"), desc));
  end
  post_all(jobs);
  finish_jobs();
endtask

// every shift: random sums, then sums that are exact multiples of half a step, so that half
// of them are ties
task automatic test_shifts();
  rsy_dd_job jobs[$];
  busy_memory();
  start_engine(5);
  for (int unsigned shift = 0; shift <= 15; shift++) begin
    rsy_dd_desc_t desc = shape(C_MIN, 0, LOG2R, 2 * BEAT_SAMPLES, 0, shift);
    int unsigned rows[][];
    int unsigned step = (shift == 0) ? 1 : (1 << (shift - 1));
    jobs.push_back(random_job($sformatf("shift %0d random", shift), desc));

    // k = 1: the odd rows are zero, so each sum is one sample of an even row
    desc = shape(C_MIN, 0, 1, 2 * BEAT_SAMPLES, 0, shift);
    random_rows(1 << desc.c, desc.len, 0, 0, rows);
    for (int r = 0; r < rows.size(); r += 2)
    for (int t = 0; t < rows[r].size(); t++)
    rows[r][t] = (step * rnd.range(0, 65535 / step)) & 16'hffff;
    jobs.push_back(place($sformatf("shift %0d ties", shift), desc, rows, no_entries));
  end
  post_all(jobs);
  finish_jobs();
endtask

// saturation at shift 0 and just above, counted against the model
task automatic test_saturation();
  rsy_dd_job jobs[$];
  rsy_dd_job quiet;
  busy_memory();
  start_engine(5);
  for (int unsigned k = 1; k <= LOG2R; k++) begin
    rsy_dd_desc_t desc = shape(C_MIN + 1, 0, k, 2 * BEAT_SAMPLES, 0, 0);
    int unsigned rows[][];
    int unsigned middle = 65536 >> k;
    jobs.push_back(random_job($sformatf("k %0d full range", k), desc));

    // sums around 65535, so that both sides of the limit occur
    random_rows(1 << desc.c, desc.len, middle - 64, middle + 63, rows);
    desc.tag = rnd.next();
    jobs.push_back(place($sformatf("k %0d at the limit", k), desc, rows, no_entries));
  end
  for (int unsigned shift = 1; shift <= 2; shift++)
  jobs.push_back(random_job($sformatf("shift %0d full range", shift),
                            shape(C_MIN, 0, LOG2R, 2 * BEAT_SAMPLES, 0, shift)));
  foreach (jobs[j])
  require(jobs[j].model.saturated() > 0, $sformatf("%0s does not saturate", jobs[j].name));
  quiet = random_job("narrow at shift 0", shape(C_MIN, 0, LOG2R, 2 * BEAT_SAMPLES, 1, 0));
  require(quiet.model.saturated() == 0, "narrow input saturates");
  jobs.push_back(quiet);
  post_all(jobs);
  finish_jobs();
endtask

// window starts at every sample position of a beat, through the table and through i*j
task automatic test_lanes();
  rsy_dd_job jobs[$];
  busy_memory();
  start_engine(5);
  for (int narrow = 0; narrow < 2; narrow++)
  for (int unsigned k = 1; k <= LOG2R; k++) begin
    int unsigned lanes = RSY_DD_BEAT_BYTES / (narrow ? 1 : 2);
    int unsigned c = $clog2(lanes);
    int unsigned tout = BEAT_SAMPLES * rnd.range(1, 2);
    int unsigned extra = 3 * lanes;
    rsy_dd_desc_t desc = shape(c, 0, k, tout, narrow, k);
    int unsigned rows[][];
    int unsigned entries[];
    desc.len += extra;
    desc.in_pitch = (longint'(desc.len) * (narrow ? 1 : 2) + 63) / 64 * 64;
    desc.use_table = 1;
    entries = new[1 << c];
    foreach (entries[r]) entries[r] = r + lanes * rnd.range(0, 2);
    random_rows(1 << c, desc.len, 0, narrow ? 255 : 65535, rows);
    jobs.push_back(place($sformatf("%0s k %0d lanes by table", narrow ? "narrow" : "wide", k),
                         desc, rows, entries));

    desc = shape(c, c - k, k, tout, narrow, k);
    jobs.push_back(random_job($sformatf("%0s k %0d lanes by i*j", narrow ? "narrow" : "wide", k),
                              desc));
  end
  post_all(jobs);
  finish_jobs();
endtask

// pitches that are multiples of 64 bytes but not of 512, so that 64 rows start at every 64-byte
// position of a 4 KB page and cross its boundary at every position
task automatic test_pitches();
  rsy_dd_job jobs[$];
  slow_memory();
  start_engine(4);
  for (int unsigned n = 0; n < 6; n++) begin
    int unsigned k = (n % LOG2R) + 1;
    int unsigned s = (n < 3) ? 0 : 6 - k;
    bit narrow = n % 2;
    rsy_dd_desc_t desc = shape(6, s, k, BEAT_SAMPLES * rnd.range(2, 8), narrow, k);
    int unsigned odd = 2 * rnd.range(0, 15) + 1;
    if (n == 5) begin
      if (desc.in_pitch % 512 == 0) desc.in_pitch += 64;
      if (desc.out_pitch % 512 == 0) desc.out_pitch += 64;
    end else begin
      desc.in_pitch = 64 * (64 + odd);
      desc.out_pitch = 64 * (64 - odd);
    end
    require(desc.in_pitch % 512 != 0 && desc.out_pitch % 512 != 0, "a pitch is a multiple of 512");
    desc.in_base = host.allocate(64 * desc.in_pitch, 4096, 4096 - 64 * rnd.range(1, 8));
    desc.out_base = host.allocate(64 * desc.out_pitch, 4096, 4096 - 64 * rnd.range(1, 8));
    jobs.push_back(random_job($sformatf("pitches %0d and %0d", desc.in_pitch, desc.out_pitch),
                              desc));
  end
  post_all(jobs);
  finish_jobs();
endtask

// four and more super-groups per job at the smallest T_out, every k
task automatic test_super_groups();
  rsy_dd_job jobs[$];
  busy_memory();
  start_engine(5);
  for (int unsigned k = 1; k <= LOG2R; k++) begin
    int unsigned c = LOG2R + 2 + (k % 2);
    jobs.push_back(random_job($sformatf("k %0d s 0", k),
                              shape(c, 0, k, BEAT_SAMPLES, rnd.percent(50), k - 1)));
    jobs.push_back(random_job($sformatf("k %0d top", k),
                              shape(c, c - k, k, BEAT_SAMPLES, rnd.percent(50), k - 1)));
  end
  post_all(jobs);
  finish_jobs();
endtask

// offset tables that just fit, then one entry past the row in a chosen super-group, which must
// end the job with RANGE before any row of that super-group is read
task automatic test_tables();
  rsy_dd_job jobs[$];
  busy_memory();
  start_engine(5);
  for (int unsigned k = 1; k <= LOG2R; k++)
  for (int unsigned variant = 0; variant < 4; variant++) begin
    int unsigned c = LOG2R + 2;
    rsy_dd_desc_t desc = shape(c, 0, k, BEAT_SAMPLES, variant % 2, 0);
    int unsigned window = desc.tout + (1 << k) - 1;
    int unsigned room = rnd.range(0, 200);
    int unsigned rows[][];
    int unsigned entries[];
    int unsigned bad_group = (variant == 1) ? 0 : (variant == 2) ? 1 : 3;
    int unsigned bad_row;
    desc.len += room;
    desc.in_pitch = (longint'(desc.len) * (desc.narrow ? 1 : 2) + 63) / 64 * 64;
    desc.use_table = 1;
    entries = new[1 << c];
    foreach (entries[r]) entries[r] = rnd.percent(25) ? room : rnd.range(0, room);
    if (variant > 0) begin
      bad_row = bad_group * ROWS + rnd.range(0, ROWS - 1);
      entries[bad_row] = room + rnd.range(1, 2);
    end
    random_rows(1 << c, desc.len, 0, desc.narrow ? 255 : 65535, rows);
    jobs.push_back(place($sformatf("k %0d table %0s", k, variant == 0 ? "fits" :
                                   $sformatf("past the row in super-group %0d", bad_group)),
                         desc, rows, entries));
    if (variant == 0) require(jobs[$].model.status == RSY_DD_ST_OK, "fitting table fails");
    else
      require(jobs[$].model.range_group == int'(bad_group), $sformatf(
              "model finds RANGE in super-group %0d, placed in %0d", jobs[$].model.range_group,
              bad_group));
  end

  // tables of several 512-byte blocks, starting inside a block
  for (int unsigned variant = 0; variant < 2; variant++) begin
    int unsigned c = (C_MAX < 10) ? C_MAX : 10;
    int unsigned k = rnd.range(1, LOG2R);
    rsy_dd_desc_t desc = shape(c, 0, k, BEAT_SAMPLES, variant, 1);
    int unsigned room = 64;
    int unsigned rows[][];
    int unsigned entries[];
    int unsigned bad_group = rnd.range((1 << c) / ROWS / 2, (1 << c) / ROWS - 1);
    desc.len += room;
    desc.in_pitch = (longint'(desc.len) * (desc.narrow ? 1 : 2) + 63) / 64 * 64;
    desc.use_table = 1;
    desc.table_base = host.allocate(2 * (1 << c) + 512, 512, 64 * rnd.range(1, 7));
    entries = new[1 << c];
    foreach (entries[r]) entries[r] = rnd.percent(10) ? room : rnd.range(0, room);
    if (variant == 1) entries[bad_group*ROWS+rnd.range(0, ROWS-1)] = room + 1;
    random_rows(1 << c, desc.len, 0, desc.narrow ? 255 : 65535, rows);
    jobs.push_back(place($sformatf("k %0d long table %0s", k, variant == 0 ? "fits" :
                                   $sformatf("past the row in super-group %0d", bad_group)),
                         desc, rows, entries));
    if (variant == 1)
      require(jobs[$].model.range_group == int'(bad_group), "long table RANGE misplaced");
  end
  post_all(jobs);
  finish_jobs();
endtask

// chains of passes over C = 256 to the full tree, each pass exact and the last one equal to
// the direct sums of the tree model
task automatic test_chains();
  int unsigned chains[$][$];
  int unsigned touts[$];
  int unsigned length;
  busy_memory();
  start_engine(4);
  chains.push_back('{1, 1, 1, 1, 1, 1, 1, 1});
  if (LOG2R == 4) begin
    chains.push_back('{4, 4});
    chains.push_back('{2, 3, 1, 2});
  end else begin
    chains.push_back('{3, 3, 2});
    chains.push_back('{2, 1, 3, 2});
  end
  foreach (chains[n]) begin
    int unsigned filterbank[][];
    rsy_dd_job last;
    chain_lengths(chains[n], BEAT_SAMPLES, touts, length);
    random_rows(256, length, 0, 255, filterbank);
    run_chain($sformatf("chain %0d", n), chains[n], BEAT_SAMPLES, filterbank, last);
    taylor_check($sformatf("chain%0d", n), filterbank, last);
  end
  finish_jobs();
endtask

// a pulse along the sweep of trial d over noise, which the full tree must show at trial d
task automatic test_pulse();
  int unsigned steps[$];
  int unsigned touts[$];
  int unsigned length;
  int unsigned filterbank[][];
  int unsigned samples[];
  int unsigned trial;
  int unsigned time_index;
  int unsigned peak = 0;
  int unsigned peak_count = 0;
  rsy_dd_job last;
  busy_memory();
  start_engine(4);
  for (int unsigned level = 0; level < 8; level += LOG2R)
  steps.push_back((8 - level < LOG2R) ? 8 - level : LOG2R);
  chain_lengths(steps, 2 * BEAT_SAMPLES, touts, length);
  trial = rnd.range(1, 255);
  time_index = rnd.range(0, 2 * BEAT_SAMPLES - 1);
  random_rows(256, length, 0, 63, filterbank);
  for (int unsigned ch = 0; ch < 256; ch++)
  filterbank[ch][time_index+tree_delay(ch, trial, 8)] += 128;
  run_chain("pulse", steps, 2 * BEAT_SAMPLES, filterbank, last);
  for (int unsigned r = 0; r < 256; r++) begin
    host.read_samples(last.model.output_row_address(r), last.desc.tout, 0, samples);
    foreach (samples[t]) begin
      if (samples[t] > peak) begin
        peak = samples[t];
        peak_count = 1;
      end else if (samples[t] == peak) begin
        peak_count++;
      end
    end
  end
  host.read_samples(last.model.output_row_address(trial), last.desc.tout, 0, samples);
  require(samples[time_index] == peak && peak_count == 1, $sformatf(
          "pulse at trial %0d time %0d: %0d there, peak %0d", trial, time_index,
          samples[time_index], peak));
  $display("pulse: trial %0d time %0d peak %0d", trial, time_index, peak);
  taylor_check("pulse", filterbank, last, trial, time_index);
  finish_jobs();
endtask

// shapes that change from job to job, posted together and served by interrupt
function automatic rsy_dd_job mixed_job(string name);
  int unsigned c = rnd.range(C_MIN, C_MIN + 3);
  int unsigned k = rnd.range(1, LOG2R);
  bit use_table = rnd.percent(30);
  int unsigned s = use_table ? 0 : rnd.range(0, c - k);
  rsy_dd_desc_t desc = shape(c, s, k, BEAT_SAMPLES * rnd.range(1, 4), rnd.percent(50),
                             rnd.range(0, 3) == 0 ? rnd.range(0, 15) : rnd.range(0, k));
  int unsigned rows[][];
  int unsigned entries[];
  if (use_table) begin
    int unsigned room = rnd.range(0, 100);
    desc.use_table = 1;
    desc.len += room;
    entries = new[1 << c];
    foreach (entries[r]) entries[r] = rnd.range(0, room);
  end
  desc.len += rnd.range(0, 40);
  desc.in_pitch = (longint'(desc.len) * (desc.narrow ? 1 : 2) + 63) / 64 * 64;
  desc.in_pitch += 64 * rnd.range(0, 3);
  desc.out_pitch += 64 * rnd.range(0, 3);
  random_rows(1 << c, desc.len, 0, desc.narrow ? 255 : 65535, rows);
  return place(name, desc, rows, entries, 64 * rnd.range(0, 63), 64 * rnd.range(0, 63));
endfunction

task automatic test_back_to_back();
  rsy_dd_job jobs[$];
  busy_memory();
  start_engine(3, 1);
  for (int n = 0; n < 8; n++) jobs.push_back(mixed_job($sformatf("batch 0 job %0d", n)));
  post_all(jobs, 1);
  jobs.delete();
  for (int n = 0; n < 10; n++) jobs.push_back(mixed_job($sformatf("batch 1 job %0d", n)));
  post_all(jobs);
  finish_jobs();
endtask

// one numbered rule broken at a time, each followed by a valid job
function automatic rsy_dd_desc_t break_rule(rsy_dd_desc_t desc, int unsigned rule, int variant);
  case (rule)
    1: if (variant == 0) desc.in_base += 32; else desc.out_base += 16;
    2: if (variant == 0) desc.in_pitch += 32; else desc.out_pitch += 8;
    3: desc.c = (variant == 0) ? LOG2R - 1 : C_MAX + 1;
    4: desc.k = (variant == 0) ? 0 : LOG2R + 1;
    5: desc.s = desc.c - desc.k + 1;
    6: desc.shift = (variant == 0) ? 16 : 31;
    7: begin
      desc.use_table = 1;
      desc.table_base = desc.in_base;
      desc.s = 1;
    end
    8: desc.tout = (variant == 0) ? 0 : BEAT_SAMPLES / 2;
    9: desc.len = (variant == 0) ? 0 : (1 << RSY_DD_LEN_LOG2_MAX) + 1;
    10: desc.len = pass_length(desc.s, desc.k, desc.tout) - 1;
    11: desc.in_pitch = (longint'(desc.len) * (desc.narrow ? 1 : 2) + 63) / 64 * 64 - 64;
    12: desc.out_pitch = (variant == 0) ? 0 : (2 * longint'(desc.tout) - 1) / 64 * 64;
    default: ;
  endcase
  return desc;
endfunction

task automatic test_invalid();
  rsy_dd_job jobs[$];
  busy_memory();
  start_engine(4);
  for (int unsigned rule = 1; rule <= RSY_DD_REF_RULES; rule++)
  for (int variant = 0; variant < 2; variant++) begin
    rsy_dd_job valid = random_job($sformatf("valid after rule %0d", rule),
                                  shape(C_MIN, 1, 2, 2 * BEAT_SAMPLES, variant, 1));
    rsy_dd_desc_t desc = break_rule(valid.desc, rule, variant);
    rsy_dd_job broken;
    desc.tag = rnd.next();
    broken = new($sformatf("rule %0d variant %0d", rule, variant), desc);
    require(broken.model.rule == rule, $sformatf("%0s fails rule %0d first", broken.name,
                                                 broken.model.rule));
    jobs.push_back(broken);
    jobs.push_back(valid);
  end
  post_all(jobs);
  finish_jobs();
endtask

// random shapes, tables, pitches, placements and memory behaviour
task automatic test_random();
  rsy_dd_job jobs[$];
  int unsigned count = plusarg_int("RANDOM_JOBS", 24);
  if (rnd.percent(50)) busy_memory();
  else slow_memory();
  u_hbm.set_r_stalls(rnd.range(0, 40));
  u_hbm.set_ready(rnd.range(40, 100), rnd.range(40, 100), rnd.range(40, 100));
  start_engine(rnd.range(2, 5), rnd.percent(50));
  for (int n = 0; n < count; n++) begin
    rsy_dd_job job = mixed_job($sformatf("random job %0d", n));
    if (rnd.percent(10)) begin
      rsy_dd_desc_t desc = break_rule(job.desc, rnd.range(1, RSY_DD_REF_RULES), rnd.range(0, 1));
      desc.tag = rnd.next();
      job = new($sformatf("random job %0d, invalid", n), desc);
      require(job.model.rule != 0, $sformatf("%0s is valid", job.describe()));
    end
    jobs.push_back(job);
    if (rnd.percent(30)) begin
      post_all(jobs, rnd.percent(50));
      jobs.delete();
    end
  end
  post_all(jobs);
  finish_jobs();
endtask

// performance

task automatic test_throughput(string name, bit narrow, int unsigned r_stalls, real target);
  rsy_dd_job job;
  rsy_dd_desc_t desc = shape(8, 0, LOG2R, 4096, narrow, narrow ? 0 : LOG2R);
  longint unsigned span;
  longint unsigned busy;
  longint unsigned wait_ring;
  longint unsigned wait_out;
  real rate;
  target_memory(r_stalls);
  host.poll_cycles = 1024;
  watchdog_limit = cycles + 800000;
  start_engine(2);
  job = random_job(name, desc);
  host.post_descriptor(job);
  finish_jobs();
  require(job.status == RSY_DD_ST_OK && job.row_read_seen && job.output_b_seen,
          "the job did not complete normally");
  span = job.last_output_b - job.first_row_offer + 1;
  rate = real'(job.model.samples_written()) / real'(span);
  host.read64(RSY_DD_REG_BUSY_LO, busy);
  host.read64(RSY_DD_REG_WAIT_RING_LO, wait_ring);
  host.read64(RSY_DD_REG_WAIT_OUT_LO, wait_out);
  $display("%0s: %0d busy cycles, %0d waiting for a row, %0d waiting for the output", name, busy,
           wait_ring, wait_out);
  $display("THROUGHPUT %0s %0s %0.3f samples per cycle, %0.3f of 2R (target %0.2f), %0d cycles",
           name, build_name, rate, rate / (2 * ROWS), target, span);
  require(rate >= target * 2 * ROWS, $sformatf("%0.3f samples per cycle is below %0.2f x 2R",
                                               rate, target));
endtask

// the next job's first row read after the previous completion, with its descriptor on chip
task automatic test_start_gap(bit use_table);
  rsy_dd_job jobs[$];
  int unsigned rows[][];
  int unsigned entries[];
  longint unsigned gap;
  rsy_dd_desc_t desc = shape(LOG2R + 2, 0, LOG2R, 1024, 1, 0);
  target_memory(25);
  start_engine(3);
  jobs.push_back(random_job("first", desc));
  desc = shape(LOG2R + 2, 0, LOG2R, BEAT_SAMPLES, 0, 1);
  if (use_table) begin
    desc.use_table = 1;
    desc.len += 8;
    entries = new[1 << desc.c];
    foreach (entries[r]) entries[r] = rnd.range(0, 8);
  end
  random_rows(1 << desc.c, desc.len, 0, 65535, rows);
  jobs.push_back(place("second", desc, rows, entries));
  post_all(jobs, 1);
  finish_jobs();
  require(jobs[1].row_read_seen && jobs[0].record_done, "no row read of the second job");
  gap = jobs[1].first_row_offer - jobs[0].record_b;
  $display("START_GAP %0s %0s %0d cycles (target 32)", use_table ? "table" : "plain", build_name,
           gap);
  require(gap <= 32, $sformatf("second job's first row read %0d cycles after the B", gap));

  // The rule counts to the first row AR only. With ARREADY always high the first table burst's
  // AR is first offered 9 cycles after the descriptor's last beat, so it is back before the B.
  if (use_table) begin
    require(jobs[1].table_read_seen && jobs[1].desc_returned, "no table read of the second job");
    $display("START_GAP table_first_burst %0s %0s", build_name,
             (jobs[1].first_table_accept > jobs[0].record_b) ? $sformatf(
             "%0d cycles", jobs[1].first_table_accept - jobs[0].record_b) : "none after the B");
    $display("START_GAP table_burst_after_descriptor %0s %0d cycles (rule 9)", build_name,
             jobs[1].first_table_accept - jobs[1].desc_return);
    require(jobs[1].first_table_accept - jobs[1].desc_return == 9, $sformatf(
            "first table AR %0d cycles after the descriptor's last beat",
            jobs[1].first_table_accept - jobs[1].desc_return));
  end
endtask

// table throughput, every variant on the same rows
localparam int unsigned RATE_TOUT = 256;
localparam int unsigned RATE_ROOM = 8;
localparam real RATE_TABLE_SHARE = 0.95;

int unsigned rate_rows[][];
longint unsigned rate_in_base = 0;

// rate from first row AR to last output B
function automatic real output_rate(rsy_dd_job job);
  return real'(job.model.samples_written()) / real'(job.last_output_b - job.first_row_offer + 1);
endfunction

// a negative table_offset gives no table
function automatic rsy_dd_job rate_job(string name, int table_offset);
  rsy_dd_desc_t desc = shape(8, 0, LOG2R, RATE_TOUT, 0, LOG2R);
  int unsigned entries[];
  desc.len += RATE_ROOM;
  desc.in_pitch = (longint'(desc.len) * 2 + 63) / 64 * 64;
  if (rate_in_base == 0) begin
    random_rows(256, desc.len, 0, 65535, rate_rows);
    rate_in_base = host.allocate(256 * desc.in_pitch);
    host.write_rows(rate_in_base, desc.in_pitch, rate_rows, 0);
  end
  desc.in_base = rate_in_base;
  desc.out_base = host.allocate(256 * desc.out_pitch);
  if (table_offset >= 0) begin
    desc.use_table = 1;
    desc.table_base = host.allocate(2 * RSY_DD_BLOCK_BYTES, RSY_DD_BLOCK_BYTES, table_offset);
    entries = new[256];
    foreach (entries[r]) entries[r] = rnd.range(0, RATE_ROOM);
    host.write_table(desc.table_base, entries);
  end
  return host.new_job(name, desc, rate_rows, entries);
endfunction

// each variant alone, or held behind a lead job so that its first table burst is read early
task automatic test_throughput_table(bit behind);
  string names[$] = '{"no table", "table in one burst", "table from a block's last 64 bytes"};
  int offsets[$] = '{-1, 0, RSY_DD_BLOCK_BYTES - 64};
  int lead_offsets[$] = '{-1, -1, -1};
  rsy_dd_job measured[$];
  real rates[$];
  target_memory(0);
  host.poll_cycles = 64;
  start_engine(2);
  if (behind) begin
    names.push_back("table behind a job with a table");
    offsets.push_back(RSY_DD_BLOCK_BYTES - 64);
    lead_offsets.push_back(RSY_DD_BLOCK_BYTES - 64);
  end
  foreach (names[n]) begin
    rsy_dd_job jobs[$];
    rsy_dd_job lead;
    rsy_dd_job job;
    if (behind) begin
      lead = rate_job($sformatf("lead of %0s", names[n]), lead_offsets[n]);
      jobs.push_back(lead);
    end
    job = rate_job(names[n], offsets[n]);
    measured.push_back(job);
    jobs.push_back(job);
    post_all(jobs, 1);
    host.wait_all();
    require(job.status == RSY_DD_ST_OK && job.row_read_seen && job.output_b_seen, $sformatf(
            "%0s did not complete normally", names[n]));
    rates.push_back(job.output_b_seen ? output_rate(job) : 0.0);
    $display("THROUGHPUT %0s %0s %0s: %0.3f samples per cycle, %0.3f of 2R, %0d cycles", test_name,
             build_name, names[n], rates[n], rates[n] / (2 * ROWS),
             job.last_output_b - job.first_row_offer + 1);
    if (behind && job.desc.use_table) begin
      require(job.table_read_seen && job.first_table_accept < lead.record_b, $sformatf(
              "%0s: first table burst not read while the lead ran", names[n]));
      $display("%0s: first table AR %0d cycles before the lead's record B, first row AR %0d after",
               names[n], longint'(lead.record_b) - longint'(job.first_table_accept),
               longint'(job.first_row_offer) - longint'(lead.record_b));
    end
  end
  finish_jobs();
  for (int n = 1; n < names.size(); n++)
  require(rates[n] >= RATE_TABLE_SHARE * rates[0], $sformatf(
          "%0s: %0.3f samples per cycle, below %0.2f x %0.3f without a table", names[n], rates[n],
          RATE_TABLE_SHARE, rates[0]));
endtask

// rows too long to hold whole, with only their windows filled
function automatic rsy_dd_job window_job(string name, rsy_dd_desc_t desc,
                                         ref int unsigned entries[]);
  rsy_dd_ref_job layout = new(desc);
  longint unsigned channels = 64'd1 << desc.c;
  int unsigned bytes = desc.narrow ? 1 : 2;
  int unsigned high = desc.narrow ? 255 : 65535;
  int unsigned rows[][];
  desc.in_base = host.allocate(channels * desc.in_pitch);
  desc.out_base = host.allocate(channels * desc.out_pitch);
  if (desc.use_table) begin
    desc.table_base = host.allocate(2 * channels, RSY_DD_BLOCK_BYTES);
    host.write_table(desc.table_base, entries);
    layout.set_offsets(entries);
  end
  rows = new[channels];
  for (int unsigned g = 0; g < (channels >> desc.k); g++)
  for (int unsigned i = 0; i < (1 << desc.k); i++) begin
    int unsigned row = layout.input_row(g, i);
    longint unsigned start = layout.window_start(g, i);
    int unsigned window[];
    window = new[layout.window()];
    rows[row] = new[start + layout.window()];
    foreach (window[t]) begin
      window[t] = rnd.range(0, high);
      rows[row][start+t] = window[t];
    end
    host.write_samples(desc.in_base + row * desc.in_pitch + start * bytes, window, desc.narrow);
  end
  return host.new_job(name, desc, rows, entries);
endfunction

// the largest L
task automatic test_row_length_max();
  localparam int unsigned OFFSET_MAX = 16'hffff;
  int unsigned length_max = 1 << RSY_DD_LEN_LOG2_MAX;
  rsy_dd_job jobs[$];
  rsy_dd_job edge_fit;
  rsy_dd_job edge_past;
  busy_memory();
  start_engine(4);
  for (int narrow = 0; narrow < 2; narrow++) begin
    rsy_dd_desc_t desc = shape(C_MIN + 1, 0, LOG2R, BEAT_SAMPLES, narrow, narrow ? 0 : LOG2R);
    rsy_dd_desc_t over;
    rsy_dd_job job;
    int unsigned entries[];
    desc.len = length_max;
    desc.in_pitch = longint'(length_max) * (narrow ? 1 : 2);
    desc.use_table = 1;
    entries = new[1 << desc.c];
    foreach (entries[r])
    entries[r] = rnd.percent(30) ? OFFSET_MAX
        : rnd.range(OFFSET_MAX - 3 * BEAT_SAMPLES, OFFSET_MAX);
    job = window_job($sformatf("largest L, %0s, table", narrow ? "narrow" : "wide"), desc, entries);
    require(job.model.status == RSY_DD_ST_OK, "largest L with a table is not OK in the model");
    jobs.push_back(job);

    // L + 1, rule 9 alone
    over = break_rule(job.desc, 9, 1);
    over.in_pitch += 64;
    over.tag = rnd.next();
    job = new($sformatf("largest L + 1, %0s", narrow ? "narrow" : "wide"), over);
    jobs.push_back(job);
    require(rsy_dd_failing_rules(over) == 1 << 8, $sformatf(
            "L + 1 fails rules 0x%0h, not rule 9 alone", rsy_dd_failing_rules(over)));

    desc = shape(C_MIN + 2, C_MIN, 2, BEAT_SAMPLES, !narrow, 1);
    desc.len = length_max;
    desc.in_pitch = longint'(length_max) * (narrow ? 2 : 1);
    jobs.push_back(window_job($sformatf("largest L, %0s, i*j", narrow ? "wide" : "narrow"), desc,
                              no_entries));
  end

  // T_out = L, rule 10 alone
  begin
    rsy_dd_desc_t desc = shape(C_MIN, 0, 1, BEAT_SAMPLES, 0, 0);
    rsy_dd_job job;
    desc.len = length_max;
    desc.tout = length_max;
    desc.in_pitch = 2 * longint'(length_max);
    desc.out_pitch = 2 * longint'(length_max);
    desc.in_base = host.allocate(4096);
    desc.out_base = host.allocate(4096);
    job = new("T_out equal to the largest L", desc);
    require(rsy_dd_failing_rules(desc) == 1 << 9, $sformatf(
            "T_out = L fails rules 0x%0h, not rule 10 alone", rsy_dd_failing_rules(desc)));
    jobs.push_back(job);
  end

  // window ending at the row's end, then one past it
  begin
    rsy_dd_desc_t desc = shape(C_MIN + 1, 0, LOG2R, BEAT_SAMPLES, 0, 1);
    int unsigned entries[];
    desc.use_table = 1;
    desc.len = OFFSET_MAX + desc.tout + ROWS - 1;
    desc.in_pitch = (longint'(desc.len) * 2 + 63) / 64 * 64;
    entries = new[1 << desc.c];
    foreach (entries[r])
    entries[r] = (r < ROWS) ? rnd.range(OFFSET_MAX - 2 * BEAT_SAMPLES, OFFSET_MAX - 1)
        : rnd.range(OFFSET_MAX - 2 * BEAT_SAMPLES, OFFSET_MAX);
    entries[ROWS+rnd.range(0, ROWS-1)] = OFFSET_MAX;
    edge_fit = window_job("window ends at the row's end", desc, entries);
    require(edge_fit.model.status == RSY_DD_ST_OK, "the window at the row's end is not OK");
    desc.len--;
    desc.tag = rnd.next();
    edge_past = window_job("window one past the row's end", desc, entries);
    require(edge_past.model.range_group == 1, $sformatf(
            "one past the row's end gives RANGE in super-group %0d", edge_past.model.range_group));
    jobs.push_back(edge_fit);
    jobs.push_back(edge_past);
  end
  post_all(jobs);
  finish_jobs();
  foreach (jobs[j])
  require(jobs[j].status == jobs[j].model.status, $sformatf("%0s completed with status %0d",
                                                            jobs[j].name, jobs[j].status));
endtask

// unlisted descriptor bits, and TABLE_BASE unaligned without Table
task automatic test_spare_bits();
  rsy_dd_desc_t full;
  bit [511:0] listed;
  rsy_dd_job jobs[$];
  full = '{default: 0};
  full.in_base = '1;
  full.out_base = '1;
  full.table_base = '1;
  full.in_pitch = '1;
  full.out_pitch = '1;
  full.len = '1;
  full.tout = '1;
  full.c = '1;
  full.s = '1;
  full.k = '1;
  full.shift = '1;
  full.narrow = 1;
  full.use_table = 1;
  full.tag = '1;
  listed = rsy_dd_desc_encode(full);
  busy_memory();
  start_engine(4);
  for (int unsigned n = 0; n < 6; n++) begin
    int unsigned k = (n % LOG2R) + 1;
    rsy_dd_job job;
    if (n % 3 == 2) begin
      int unsigned rows[][];
      int unsigned entries[];
      rsy_dd_desc_t desc = shape(C_MIN + 1, 0, k, 2 * BEAT_SAMPLES, n % 2, k);
      desc.use_table = 1;
      desc.len += BEAT_SAMPLES;
      desc.in_pitch = (longint'(desc.len) * (desc.narrow ? 1 : 2) + 63) / 64 * 64;
      entries = new[1 << desc.c];
      foreach (entries[r]) entries[r] = rnd.range(0, BEAT_SAMPLES);
      random_rows(1 << desc.c, desc.len, 0, desc.narrow ? 255 : 65535, rows);
      job = place($sformatf("spare bits %0d, table", n), desc, rows, entries);
    end else begin
      rsy_dd_desc_t desc = shape(C_MIN + 1, n % 2, k, 2 * BEAT_SAMPLES, n % 2, k);
      desc.table_base = host.allocate(4096, 4096, 2 * rnd.range(1, 31) + 1);
      job = random_job($sformatf("spare bits %0d, odd TABLE_BASE", n), desc);
    end
    require(job.model.rule == 0, $sformatf("%0s breaks rule %0d", job.name, job.model.rule));
    if (n < 3) job.words |= ~listed;
    else for (int w = 0; w < 16; w++) job.words[32*w+:32] |= rnd.next() & ~listed[32*w+:32];
    jobs.push_back(job);
  end
  post_all(jobs);
  finish_jobs();
endtask

// pitches near 4 GB and high bases
task automatic test_wide_pitches();
  rsy_dd_job jobs[$];
  busy_memory();
  start_engine(4);
  for (int unsigned n = 0; n < 3; n++) begin
    int unsigned k = (n == 0) ? LOG2R : n;
    rsy_dd_desc_t desc = shape(C_MIN, (n == 2) ? 1 : 0, k, 2 * BEAT_SAMPLES, n == 1, k);
    longint unsigned channels = 64'd1 << desc.c;
    desc.in_pitch = 64'hffff_ffc0;
    desc.out_pitch = (n == 1) ? 64'h8000_0040 : 64'hffff_ffc0;
    if (n == 2) begin
      desc.in_base = 64'hf0_0000_0000 - channels * desc.in_pitch + 64 * (channels / 2);
      desc.out_base = 64'hff_0000_0000 - channels * desc.out_pitch;
    end else begin
      // later rows cross a 4 GB boundary
      desc.in_base = host.allocate(channels * 64'h1_0000_0000, 64'h1_0000_0000,
                                   64 * (channels / 2));
      desc.out_base = host.allocate(channels * 64'h1_0000_0000, 64'h1_0000_0000, 64);
    end
    jobs.push_back(random_job($sformatf("pitches 0x%0h and 0x%0h", desc.in_pitch,
                                        desc.out_pitch), desc));
  end
  post_all(jobs);
  finish_jobs();
endtask

// full-scale samples outside the windows. In-window sums never saturate, so a sample taken
// from outside a window, or a saturation counted on a dropped pair past T_out, shows.
task automatic test_outside_windows();
  rsy_dd_job jobs[$];
  busy_memory();
  start_engine(5);
  for (int narrow = 0; narrow < 2; narrow++)
  for (int unsigned k = 1; k <= LOG2R; k++)
  for (int use_table = 0; use_table < 2; use_table++) begin
    int unsigned c = C_MIN + 1;
    int unsigned full = narrow ? 255 : 65535;
    int unsigned high = (65535 >> k) < full ? (65535 >> k) : full;
    int unsigned room = 3 * BEAT_SAMPLES + 5;
    rsy_dd_desc_t desc = shape(c, use_table ? 0 : c - k, k, BEAT_SAMPLES, narrow, 0);
    rsy_dd_ref_job layout;
    int unsigned rows[][];
    int unsigned entries[];
    rsy_dd_job job;
    if (use_table) begin
      desc.use_table = 1;
      desc.len += room;
      entries = new[1 << c];
      foreach (entries[r]) entries[r] = rnd.range(0, room);
    end
    desc.in_pitch = (longint'(desc.len) * (narrow ? 1 : 2) + 63) / 64 * 64 + 64;
    layout = new(desc);
    if (use_table) layout.set_offsets(entries);

    // whole pitch at full scale
    random_rows(1 << c, desc.in_pitch / (narrow ? 1 : 2), full, full, rows);
    for (int unsigned g = 0; g < ((1 << c) >> k); g++)
    for (int unsigned i = 0; i < (1 << k); i++) begin
      int unsigned row = layout.input_row(g, i);
      longint unsigned start = layout.window_start(g, i);
      for (int unsigned t = 0; t < layout.window(); t++) rows[row][start+t] = rnd.range(0, high);
    end
    job = place($sformatf("%0s k %0d %0s", narrow ? "narrow" : "wide", k,
                          use_table ? "table" : "i*j"), desc, rows, entries);
    require(job.model.status == RSY_DD_ST_OK && job.model.saturated() == 0, $sformatf(
            "%0s: status %0d, %0d saturated in the model", job.name, job.model.status,
            job.model.saturated()));
    jobs.push_back(job);
  end
  post_all(jobs);
  finish_jobs();
endtask

task automatic run_tests(string name, output bit handled);
  handled = 1;
  case (name)
    "shapes": test_shapes();
    "channels": test_channels();
    "levels": test_levels();
    "widths": test_widths();
    "shifts": test_shifts();
    "saturation": test_saturation();
    "lanes": test_lanes();
    "pitches": test_pitches();
    "super_groups": test_super_groups();
    "tables": test_tables();
    "chains": test_chains();
    "pulse": test_pulse();
    "back_to_back": test_back_to_back();
    "invalid": test_invalid();
    "random": test_random();
    "throughput_wide": test_throughput(name, 0, 0, 0.90);
    "throughput_wide_stall": test_throughput(name, 0, 25, 0.70);
    "throughput_narrow_stall": test_throughput(name, 1, 25, 0.90);
    "start_gap": test_start_gap(0);
    "start_gap_table": test_start_gap(1);
    "throughput_table": test_throughput_table(0);
    "throughput_table_behind": test_throughput_table(1);
    "row_length_max": test_row_length_max();
    "spare_bits": test_spare_bits();
    "wide_pitches": test_wide_pitches();
    "outside_windows": test_outside_windows();
    default: handled = 0;
  endcase
endtask

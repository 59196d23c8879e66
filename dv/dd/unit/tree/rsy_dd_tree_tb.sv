module rsy_dd_tree_tb;
  `include "rsy_dd_params.vh"

  localparam int R = RSY_DD_R;
  localparam int LOG2R = RSY_DD_LOG2R;
  localparam int DW = RSY_DD_AXI_DW;
  localparam int BB = RSY_DD_BURST_BEATS;
  localparam int BW = RSY_DD_BURST_W;
  localparam int LW = RSY_DD_LANE_W;
  localparam int AW = RSY_DD_RING_AW;
  localparam int S = RSY_DD_BEAT_S16;
  localparam int WORDS = RSY_DD_RING_WORDS;
  localparam int SLOTS = RSY_DD_RING_SLOTS;
  localparam int LAG = R / 2;
  localparam int MAX_CYCLES = 400000;

  typedef struct {
    int ring;
    int slot;
    int stream;
    int index;
    int first;
    int last;
    longint due;
  } burst_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle;
  int errors;

  // network ports
  logic job_start;
  logic job_active;
  logic job_invalid;
  logic job_stop;
  logic [3:0] job_c;
  logic [RSY_DD_K_W-1:0] job_k;
  logic [RSY_DD_LEN_W-1:0] job_tout;
  logic job_narrow;
  logic [RSY_DD_SHIFT_W-1:0] job_shift;
  logic [R-1:0] fetch_stream_valid;
  logic [R*BW-1:0] fetch_stream_word;
  logic [R*LW-1:0] fetch_stream_lane;
  logic rtn_fill_valid;
  logic [RSY_DD_ROW_W-1:0] rtn_fill_ring;
  logic [RSY_DD_SLOT_W-1:0] rtn_fill_slot;
  logic [R-1:0] rtn_ring_grant;
  logic [R*DW-1:0] rtn_ring_data;
  logic out_tree_ready;
  logic [R-1:0] tree_slot_free;
  logic [R-1:0] tree_ring_read;
  logic [R*AW-1:0] tree_ring_addr;
  logic tree_out_valid;
  logic tree_out_keep;
  logic [R*32-1:0] tree_out_data;
  logic [2*R-1:0] tree_out_sat;
  logic tree_wait_ring;
  logic tree_wait_out;

  // test knobs
  string test;
  longint unsigned rng;
  int refuse_mode;
  int refuse_pct;
  bit serial_fill;
  int stall_pct;
  int ready_pct;
  int lat_min;
  int lat_max;
  int edge_pct;

  // job under test
  bit model_on;
  bit model_stop;
  int cfg_k;
  int cfg_groups;
  int cfg_tout;
  bit cfg_narrow;
  int cfg_shift;
  int cfg_window;
  int cfg_pairs;
  int cfg_lanes;
  int samples[];
  int start_word[];
  int start_lane[];
  int start_slot[];
  int expected[];
  bit expected_flag[];
  int expected_sat;
  int delays[R][R];
  longint job_begin;

  // fetch and fill model
  logic [DW-1:0] ring_mem[R][WORDS];
  bit word_valid[R][WORDS];
  bit word_read[R][WORDS];
  bit slot_filled[R][SLOTS];
  int alloc_stream[R];
  int alloc_burst[R];
  int alloc_slot[R];
  int free_count[R];
  int free_slot[R];
  int read_stream[R];
  int read_beat[R];
  burst_t pending[$];
  burst_t active;
  int active_beats;
  bit active_on;
  int refuse_run[R];
  logic [R-1:0] refuse;

  // results
  longint pops;
  longint kept;
  longint sat_seen;
  longint wait_out_seen;
  longint wait_out_held;
  longint wait_ring_seen;
  longint first_pop;
  longint second_pop;
  longint last_pop;
  longint reads;

  rsy_dd_tree u_dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .job_start         (job_start),
    .job_active        (job_active),
    .job_invalid       (job_invalid),
    .job_stop          (job_stop),
    .job_c             (job_c),
    .job_k             (job_k),
    .job_tout          (job_tout),
    .job_narrow        (job_narrow),
    .job_shift         (job_shift),
    .fetch_stream_valid(fetch_stream_valid),
    .fetch_stream_word (fetch_stream_word),
    .fetch_stream_lane (fetch_stream_lane),
    .rtn_fill_valid    (rtn_fill_valid),
    .rtn_fill_ring     (rtn_fill_ring),
    .rtn_fill_slot     (rtn_fill_slot),
    .rtn_ring_grant    (rtn_ring_grant),
    .rtn_ring_data     (rtn_ring_data),
    .out_tree_ready    (out_tree_ready),
    .tree_slot_free    (tree_slot_free),
    .tree_ring_read    (tree_ring_read),
    .tree_ring_addr    (tree_ring_addr),
    .tree_out_valid    (tree_out_valid),
    .tree_out_keep     (tree_out_keep),
    .tree_out_data     (tree_out_data),
    .tree_out_sat      (tree_out_sat),
    .tree_wait_ring    (tree_wait_ring),
    .tree_wait_out     (tree_wait_out)
  );

  always #5 clk = ~clk;

  // bench random numbers, seeded from +SEED
  function automatic int unsigned rnd(int unsigned range);
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return (range == 0) ? 0 : int'(rng % range);
  endfunction

  function automatic bit chance(int pct);
    return rnd(100) < pct;
  endfunction

  // delay of input row i in output row e of a pass of k steps
  function automatic int delay(int k, int i, int e);
    int total = 0;
    for (int l = 1; l <= k; l++) begin
      if ((i >> (l - 1)) & 1) total += ((e >> (k - l)) + 1) / 2;
    end
    return total;
  endfunction

  function automatic int round_shift(int sum, int shift, output bit sat);
    int q = sum >> shift;
    int r = sum & ((1 << shift) - 1);
    int h = (shift == 0) ? 0 : (1 << (shift - 1));
    if (shift > 0 && (r > h || (r == h && (q & 1)))) q++;
    sat = (q > 65535);
    return sat ? 65535 : q;
  endfunction

  function automatic int sample_at(int stream, int t);
    return samples[stream * cfg_window + t];
  endfunction

  // the pass formula against k single steps, on the bench's own arrays
  task automatic check_math();
    int length = 24;
    for (int k = 1; k <= LOG2R; k++) begin
      int rows = 1 << k;
      int x[][];
      int y[][];
      x = new[rows];
      for (int i = 0; i < rows; i++) begin
        x[i] = new[length + rows];
        foreach (x[i, t]) x[i][t] = rnd(65536);
      end
      y = x;
      // level s holds rows/2^s subbands of 2^s trials, row u*2^s + j
      for (int s = 0; s < k; s++) begin
        int z[][];
        int trials = 1 << s;
        z = new[rows];
        for (int m = 0; m < rows / (2 * trials); m++) begin
          for (int d = 0; d < 2 * trials; d++) begin
            z[m*2*trials+d] = new[length + rows];
            for (int t = 0; t + (d + 1) / 2 < length + rows; t++) begin
              z[m*2*trials+d][t] = y[(2*m)*trials+d/2][t] + y[(2*m+1)*trials+d/2][t+(d+1)/2];
            end
          end
        end
        y = z;
      end
      for (int e = 0; e < rows; e++) begin
        for (int t = 0; t < length; t++) begin
          int sum = 0;
          for (int i = 0; i < rows; i++) sum += x[i][t+delay(k, i, e)];
          if (sum != y[e][t]) begin
            $error("pass formula k %0d row %0d time %0d: %0d, single steps %0d", k, e, t, sum,
                   y[e][t]);
            errors++;
          end
        end
      end
    end
  endtask

  // samples and expected outputs of one job
  task automatic plan_job(int k, int groups, int tout, bit narrow, int shift, int values);
    int streams;
    cfg_k = k;
    cfg_groups = groups;
    cfg_tout = tout;
    cfg_narrow = narrow;
    cfg_shift = shift;
    cfg_window = tout + (1 << k) - 1;
    cfg_pairs = (tout + (1 << k)) / 2;
    cfg_lanes = narrow ? 2 * S : S;
    streams = groups * R;
    samples = new[streams * cfg_window];
    start_word = new[streams];
    start_lane = new[streams];
    start_slot = new[streams];
    foreach (samples[index]) begin
      int top = narrow ? 256 : 65536;
      case (values)
        0: samples[index] = rnd(top);
        1: samples[index] = top - 1 - rnd(top / 16);
        default: samples[index] = chance(50) ? rnd(16) : top - 1 - rnd(16);
      endcase
    end
    foreach (start_word[stream]) begin
      start_word[stream] = rnd(BB);
      start_lane[stream] = chance(edge_pct) ? cfg_lanes - 1 - rnd(2) : rnd(cfg_lanes);
    end
    expected = new[streams * tout];
    expected_flag = new[streams * tout];
    expected_sat = 0;
    for (int i = 0; i < (1 << k); i++) begin
      for (int e = 0; e < (1 << k); e++) delays[i][e] = delay(k, i, e);
    end
    for (int q = 0; q < groups; q++) begin
      for (int p = 0; p < R; p++) begin
        int base = (p >> k) << k;
        int e = p & ((1 << k) - 1);
        for (int t = 0; t < tout; t++) begin
          int sum = 0;
          bit sat;
          for (int i = 0; i < (1 << k); i++) begin
            sum += samples[(q*R+base+i)*cfg_window+t+delays[i][e]];
          end
          expected[(q*R+p)*tout+t] = round_shift(sum, shift, sat);
          expected_flag[(q*R+p)*tout+t] = sat;
          expected_sat += sat;
        end
      end
    end
  endtask

  function automatic int stream_beats(int stream);
    return (start_lane[stream] + cfg_window + cfg_lanes - 1) / cfg_lanes;
  endfunction

  // beat b of a stream as it lies in memory, garbage outside the window
  function automatic logic [DW-1:0] stream_beat(int stream, int b);
    logic [DW-1:0] beat;
    for (int word = 0; word < DW / 32; word++) beat[word*32+:32] = rnd(0) ^ 32'(rng);
    for (int lane = 0; lane < cfg_lanes; lane++) begin
      int t = b * cfg_lanes + lane - start_lane[stream];
      if (t >= 0 && t < cfg_window) begin
        if (cfg_narrow) beat[lane*8+:8] = 8'(sample_at(stream, t));
        else beat[lane*16+:16] = 16'(sample_at(stream, t));
      end
    end
    return beat;
  endfunction

  task automatic reset_model();
    pending.delete();
    active_on = 1'b0;
    for (int p = 0; p < R; p++) begin
      alloc_stream[p] = 0;
      alloc_burst[p] = 0;
      alloc_slot[p] = 0;
      free_count[p] = SLOTS;
      free_slot[p] = 0;
      read_stream[p] = 0;
      read_beat[p] = 0;
      refuse_run[p] = 0;
      for (int s = 0; s < SLOTS; s++) slot_filled[p][s] = 1'b0;
      for (int w = 0; w < WORDS; w++) begin
        word_valid[p][w] = 1'b0;
        word_read[p][w] = 1'b0;
      end
    end
    pops = 0;
    kept = 0;
    sat_seen = 0;
    wait_out_seen = 0;
    wait_out_held = 0;
    wait_ring_seen = 0;
    first_pop = -1;
    second_pop = -1;
    last_pop = -1;
    reads = 0;
  endtask

  // a burst lands: its words are written and the fill notice goes out
  task automatic land(burst_t burst);
    int stream = burst.stream;
    for (int w = burst.first; w <= burst.last; w++) begin
      int b = burst.index * BB + w - start_word[stream];
      ring_mem[burst.ring][burst.slot*BB+w] = stream_beat(stream, b);
      word_valid[burst.ring][burst.slot*BB+w] = 1'b1;
      word_read[burst.ring][burst.slot*BB+w] = 1'b0;
    end
    slot_filled[burst.ring][burst.slot] = 1'b1;
    rtn_fill_valid <= 1'b1;
    rtn_fill_ring <= RSY_DD_ROW_W'(burst.ring);
    rtn_fill_slot <= RSY_DD_SLOT_W'(burst.slot);
  endtask

  // fetch side: slots handed out in order, a stream start with each first burst
  task automatic allocate();
    for (int p = 0; p < R; p++) begin
      int stream;
      int beats;
      int slots;
      burst_t burst;
      if (alloc_stream[p] >= cfg_groups || free_count[p] == 0 || !chance(60)) continue;
      stream = alloc_stream[p] * R + p;
      beats = stream_beats(stream);
      slots = (start_word[stream] + beats - 1) / BB + 1;
      burst.ring = p;
      burst.slot = alloc_slot[p];
      burst.stream = stream;
      burst.index = alloc_burst[p];
      burst.first = (alloc_burst[p] == 0) ? start_word[stream] : 0;
      burst.last = start_word[stream] + beats - 1 - alloc_burst[p] * BB;
      if (burst.last > BB - 1) burst.last = BB - 1;
      burst.due = cycle + lat_min + rnd(lat_max - lat_min + 1);
      if (alloc_burst[p] == 0) begin
        start_slot[stream] = alloc_slot[p];
        fetch_stream_valid[p] <= 1'b1;
        fetch_stream_word[p*BW+:BW] <= BW'(start_word[stream]);
        fetch_stream_lane[p*LW+:LW] <= LW'(start_lane[stream]);
      end
      pending.push_back(burst);
      free_count[p]--;
      alloc_slot[p] = (alloc_slot[p] + 1) % SLOTS;
      alloc_burst[p]++;
      if (alloc_burst[p] == slots) begin
        alloc_burst[p] = 0;
        alloc_stream[p]++;
      end
    end
  endtask

  // return side: one notice a cycle, either at once or beat by beat over one R channel
  task automatic fill();
    int chosen = -1;
    int due = 0;
    foreach (pending[index]) begin
      if (pending[index].due <= cycle) begin
        due++;
        if (rnd(due) == 0) chosen = index;
      end
    end
    if (serial_fill) begin
      if (!active_on && chosen >= 0) begin
        active = pending[chosen];
        pending.delete(chosen);
        active_on = 1'b1;
        active_beats = active.last - active.first + 1;
      end
      if (active_on && !chance(stall_pct)) begin
        refuse[active.ring] <= 1'b1;
        active_beats--;
        if (active_beats == 0) begin
          land(active);
          active_on = 1'b0;
        end
      end
    end else if (chosen >= 0) begin
      land(pending[chosen]);
      if (refuse_mode == 2) refuse_run[pending[chosen].ring] = pending[chosen].last -
          pending[chosen].first + 1;
      pending.delete(chosen);
    end
  endtask

  // ring read port: grant, data the next cycle, and the read order of each stream
  task automatic serve_reads();
    for (int p = 0; p < R; p++) begin
      logic [DW-1:0] data;
      for (int word = 0; word < DW / 32; word++) data[word*32+:32] = 32'(rng) ^ rnd(0);
      if (tree_ring_read[p] && rtn_ring_grant[p]) begin
        int addr = int'(tree_ring_addr[p*AW+:AW]);
        int stream = read_stream[p] * R + p;
        int position = start_word[stream] + read_beat[p];
        int slot = (start_slot[stream] + position / BB) % SLOTS;
        int word = position % BB;
        reads++;
        if (read_stream[p] >= cfg_groups || addr != slot * BB + word) begin
          $error("ring %0d read word %0d, expected slot %0d word %0d of stream %0d beat %0d",
                 p, addr, slot, word, read_stream[p], read_beat[p]);
          errors++;
        end else if (!word_valid[p][addr]) begin
          $error("ring %0d read word %0d before it was written", p, addr);
          errors++;
        end
        word_read[p][addr] = 1'b1;
        data = ring_mem[p][addr];
        read_beat[p]++;
        if (read_beat[p] == stream_beats(stream)) begin
          read_beat[p] = 0;
          read_stream[p]++;
        end
      end
      rtn_ring_data[p*DW+:DW] <= data;
    end
  endtask

  // slots come back in order, after every written word was read
  task automatic take_frees();
    for (int p = 0; p < R; p++) begin
      if (!tree_slot_free[p]) continue;
      if (free_count[p] == SLOTS || !slot_filled[p][free_slot[p]]) begin
        $error("ring %0d freed slot %0d that holds no landed burst", p, free_slot[p]);
        errors++;
        continue;
      end
      for (int w = 0; w < BB; w++) begin
        int addr = free_slot[p] * BB + w;
        if (word_valid[p][addr] && !word_read[p][addr]) begin
          $error("ring %0d freed slot %0d before reading word %0d", p, free_slot[p], w);
          errors++;
        end
        word_valid[p][addr] = 1'b0;
      end
      slot_filled[p][free_slot[p]] = 1'b0;
      free_slot[p] = (free_slot[p] + 1) % SLOTS;
      free_count[p]++;
    end
  endtask

  // every pair taken is checked against the pass formula
  task automatic check_output();
    int q;
    int n;
    bit keep;
    if (!(tree_out_valid && out_tree_ready)) return;
    q = int'(pops / cfg_pairs);
    n = int'(pops % cfg_pairs);
    keep = (2 * n < cfg_tout);
    if (first_pop < 0) first_pop = cycle;
    if (pops == cfg_pairs) second_pop = cycle;
    last_pop = cycle;
    pops++;
    if (q >= cfg_groups) begin
      $error("pair %0d offered after the last super-group", pops - 1);
      errors++;
      return;
    end
    if (tree_out_keep !== keep) begin
      $error("super-group %0d pair %0d: keep %0b, expected %0b", q, n, tree_out_keep, keep);
      errors++;
    end
    if (!keep) return;
    kept++;
    for (int p = 0; p < R; p++) begin
      for (int half = 0; half < 2; half++) begin
        int want = expected[(q*R+p)*cfg_tout+2*n+half];
        int seen = int'(tree_out_data[p*32+half*16+:16]);
        bit flag = expected_flag[(q*R+p)*cfg_tout+2*n+half];
        sat_seen += tree_out_sat[2*p+half];
        if (tree_out_sat[2*p+half] !== flag) begin
          if (errors < 20) begin
            $error("super-group %0d row %0d time %0d: saturation flag %0b, expected %0b", q, p,
                   2 * n + half, tree_out_sat[2*p+half], flag);
          end
          errors++;
        end
        if (seen != want) begin
          if (errors < 20) begin
            $error("super-group %0d row %0d time %0d: %0d, expected %0d (k %0d narrow %0b shift %0d)",
                   q, p, 2 * n + half, seen, want, cfg_k, cfg_narrow, cfg_shift);
          end
          errors++;
        end
      end
    end
  endtask

  // bench models, one step per clock
  always @(posedge clk) begin
    cycle++;
    fetch_stream_valid <= '0;
    rtn_fill_valid <= 1'b0;
    refuse <= '0;
    if (rst_n && model_on && !job_start) begin
      wait_out_held += (tree_out_valid && !out_tree_ready);
      wait_out_seen += tree_wait_out;
      wait_ring_seen += tree_wait_ring;
      check_output();
      serve_reads();
      take_frees();
      if (!model_stop) begin
        allocate();
        fill();
      end
      for (int p = 0; p < R; p++) begin
        if (refuse_mode == 1 && chance(refuse_pct)) refuse[p] <= 1'b1;
        if (refuse_run[p] > 0) begin
          refuse[p] <= 1'b1;
          refuse_run[p]--;
        end
      end
    end else begin
      for (int p = 0; p < R; p++) rtn_ring_data[p*DW+:DW] <= {(DW / 32) {32'(rnd(0) ^ rng)}};
    end
    out_tree_ready <= chance(ready_pct);
  end

  assign rtn_ring_grant = tree_ring_read & ~refuse;

  task automatic start_job(bit invalid);
    reset_model();
    @(posedge clk);
    job_start <= 1'b1;
    job_active <= 1'b1;
    job_invalid <= invalid;
    job_stop <= 1'b0;
    @(posedge clk);
    job_start <= 1'b0;
    job_c <= 4'(LOG2R + $clog2(cfg_groups));
    job_k <= RSY_DD_K_W'(cfg_k);
    job_tout <= RSY_DD_LEN_W'(cfg_tout);
    job_narrow <= cfg_narrow;
    job_shift <= RSY_DD_SHIFT_W'(cfg_shift);
    model_on = !invalid;
    model_stop = 1'b0;
  endtask

  task automatic end_job();
    repeat (4) @(posedge clk);
    job_active <= 1'b0;
    job_invalid <= 1'b0;
    job_stop <= 1'b0;
    @(posedge clk);
    model_on = 1'b0;
  endtask

  // one whole job, checked position by position
  task automatic run_job(int k, int groups, int tout, bit narrow, int shift, int values);
    longint started;
    longint total;
    plan_job(k, groups, tout, narrow, shift, values);
    start_job(1'b0);
    started = cycle;
    job_begin = cycle;
    total = longint'(groups) * cfg_pairs;
    while (pops < total && cycle - started < MAX_CYCLES) @(posedge clk);
    if (pops < total) begin
      $error("job k %0d narrow %0b: %0d of %0d pairs after %0d cycles", k, narrow, pops, total,
             MAX_CYCLES);
      errors++;
    end
    repeat (40) @(posedge clk);
    if (pops != total) begin
      $error("job k %0d: %0d pairs offered, expected %0d", k, pops, total);
      errors++;
    end
    if (kept != longint'(groups) * tout / 2) begin
      $error("job k %0d: %0d kept pairs, expected %0d", k, kept, groups * tout / 2);
      errors++;
    end
    if (sat_seen != expected_sat) begin
      $error("job k %0d: %0d saturation flags on kept positions, expected %0d", k, sat_seen,
             expected_sat);
      errors++;
    end
    if (wait_out_seen != wait_out_held) begin
      $error("job k %0d: %0d wait_out pulses for %0d held cycles", k, wait_out_seen,
             wait_out_held);
      errors++;
    end
    for (int p = 0; p < R; p++) begin
      if (free_count[p] != SLOTS || read_stream[p] != groups || alloc_stream[p] != groups) begin
        $error("ring %0d: %0d slots free, %0d streams read of %0d", p, free_count[p],
               read_stream[p], groups);
        errors++;
      end
    end
    $display("job k %0d groups %0d T_out %0d narrow %0b shift %0d: %0d pairs in %0d cycles, %0d saturated, wait ring %0d out %0d",
             k, groups, tout, narrow, shift, pops, last_pop - first_pop + 1, expected_sat,
             wait_ring_seen, wait_out_seen);
    end_job();
  endtask

  // a job stopped part way, whose reads, frees and outputs must cease at once
  task automatic stop_job(int k, int groups, int tout, bit narrow);
    int after;
    longint at_stop;
    plan_job(k, groups, tout, narrow, 3, 0);
    start_job(1'b0);
    after = 20 + rnd(groups * cfg_pairs);
    repeat (after) @(posedge clk);
    job_stop <= 1'b1;
    @(posedge clk);
    model_stop = 1'b1;
    at_stop = pops;
    repeat (3) @(posedge clk);
    for (int wait_cycle = 0; wait_cycle < 60; wait_cycle++) begin
      @(posedge clk);
      if (tree_out_valid || tree_ring_read != '0 || tree_slot_free != '0) begin
        $error("network still active %0d cycles into a stop", wait_cycle + 3);
        errors++;
        break;
      end
    end
    $display("stopped job k %0d after %0d cycles, %0d pairs taken", k, after, at_stop);
    end_job();
  endtask

  task automatic invalid_job();
    plan_job(1, 1, S, 1'b0, 0, 0);
    start_job(1'b1);
    for (int wait_cycle = 0; wait_cycle < 80; wait_cycle++) begin
      @(posedge clk);
      if (tree_out_valid || tree_ring_read != '0 || tree_wait_ring) begin
        $error("invalid job moved the network");
        errors++;
        break;
      end
    end
    end_job();
  endtask

  function automatic int random_k();
    return 1 + rnd(LOG2R);
  endfunction

  function automatic int random_groups();
    return 1 << rnd(2);
  endfunction

  function automatic int random_tout();
    return S * (1 + rnd(4));
  endfunction

  initial begin
    int seed;
    int jobs;
    if (!$value$plusargs("TEST=%s", test)) test = "basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    errors = 0;
    cycle = 0;
    refuse_mode = 1;
    refuse_pct = 25;
    serial_fill = 1'b0;
    stall_pct = 0;
    ready_pct = 70;
    lat_min = 4;
    lat_max = 60;
    edge_pct = 10;
    model_on = 1'b0;
    model_stop = 1'b0;
    job_start = 1'b0;
    job_active = 1'b0;
    job_invalid = 1'b0;
    job_stop = 1'b0;
    job_c = '0;
    job_k = '0;
    job_tout = '0;
    job_narrow = 1'b0;
    job_shift = '0;
    fetch_stream_valid = '0;
    fetch_stream_word = '0;
    fetch_stream_lane = '0;
    rtn_fill_valid = 1'b0;
    rtn_fill_ring = '0;
    rtn_fill_slot = '0;
    rtn_ring_data = '0;
    out_tree_ready = 1'b0;
    refuse = '0;
    reset_model();

    check_math();

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    case (test)
      "basic": begin
        for (jobs = 0; jobs < 6; jobs++) begin
          run_job(random_k(), random_groups(), random_tout(), rnd(2), rnd(16), 0);
        end
      end
      "every_k": begin
        for (int k = 1; k <= LOG2R; k++) begin
          run_job(k, 2, random_tout(), 1'b0, rnd(5), 0);
          run_job(k, 2, random_tout(), 1'b1, rnd(5), 0);
        end
      end
      "saturate": begin
        ready_pct = 90;
        for (jobs = 0; jobs < 6; jobs++) begin
          run_job(random_k(), random_groups(), random_tout(), rnd(2), rnd(3), 1 + rnd(2));
        end
      end
      "starve": begin
        // reads mostly refused and streams starting at the end of a beat, so
        // the readers often hold a single beat
        refuse_pct = 75;
        ready_pct = 95;
        lat_max = 200;
        edge_pct = 60;
        for (jobs = 0; jobs < 6; jobs++) begin
          run_job(random_k(), random_groups(), random_tout(), rnd(2), rnd(16), 0);
        end
      end
      "burst": begin
        refuse_mode = 2;
        serial_fill = 1'b1;
        stall_pct = 25;
        ready_pct = 85;
        for (jobs = 0; jobs < 4; jobs++) begin
          run_job(random_k(), random_groups(), random_tout(), rnd(2), rnd(16), 0);
        end
      end
      "stop": begin
        for (jobs = 0; jobs < 3; jobs++) begin
          stop_job(random_k(), 2, random_tout(), rnd(2));
          run_job(random_k(), random_groups(), random_tout(), rnd(2), rnd(16), 0);
        end
        invalid_job();
        run_job(LOG2R, 2, random_tout(), 1'b0, 4, 0);
      end
      "rate", "rate_narrow": begin
        // Fills keep well ahead and out always takes, so once the rings are
        // primed in the first super-group every later one costs exactly its pairs.
        ready_pct = 100;
        lat_min = 2;
        lat_max = 8;
        run_job(LOG2R, 4, 16 * S, test == "rate_narrow", LOG2R, 0);
        if (last_pop - second_pop + 1 != 3 * cfg_pairs) begin
          $error("super-groups 1 to 3 took %0d cycles for %0d pairs", last_pop - second_pop + 1,
                 3 * cfg_pairs);
          errors++;
        end
      end
      "rate_serial": begin
        // C = 256 and T_out = 4096 over one R channel of a beat a cycle
        refuse_mode = 2;
        serial_fill = 1'b1;
        ready_pct = 100;
        lat_min = 2;
        lat_max = 8;
        for (int stalls = 0; stalls <= 25; stalls += 25) begin
          real rate;
          stall_pct = stalls;
          run_job(LOG2R, 256 / R, 4096, 1'b0, LOG2R, 0);
          rate = real'(pops) / real'(last_pop - job_begin);
          $display("R stalls %0d%%: %0.3f of full rate", stalls, rate);
          if (rate < ((stalls == 0) ? 0.90 : 0.70)) begin
            $error("rate %0.3f below the specification's figure", rate);
            errors++;
          end
        end
      end
      default: begin
        $error("unknown test %s", test);
        errors++;
      end
    endcase

    if (errors == 0) $display("TEST %s PASS", test);
    else $display("TEST %s FAIL with %0d errors", test, errors);
    $finish;
  end

  // cycle watchdog
  initial begin
    #(64'd10 * 64'd4000000);
    $error("watchdog: test %s did not finish", test);
    $finish;
  end

endmodule

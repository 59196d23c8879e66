module rsy_dd_out_tb;
  `include "rsy_dd_params.vh"

  localparam int R = RSY_DD_R;
  localparam int LOG2R = RSY_DD_LOG2R;
  localparam int DW = RSY_DD_AXI_DW;
  localparam int S = RSY_DD_BEAT_S16;
  localparam int BEAT_BYTES = RSY_DD_BEAT_BYTES;
  localparam int BB = RSY_DD_BURST_BEATS;
  localparam int MAX_OUT = RSY_DD_WR_OUTSTANDING;
  localparam int RECORD_BEATS = RSY_DD_DESC_BEATS;
  localparam longint DESC_REGION = 64'h80_0000_0000;
  localparam longint WATCHDOG = 2_000_000;
  localparam longint RACE_WATCHDOG = 20_000;

  typedef struct {
    int id;
    longint base;
    longint pitch;
    int tout;
    int c;
    int tag;
    longint desc;
    bit invalid;
    int stop_after;
    int error_burst;
    bit record_error;
  } job_t;

  typedef struct {
    longint addr;
    int len;
    bit record;
    bit accepted;
    bit w_done;
    int resp;
  } burst_t;

  typedef struct {
    longint due;
    int resp;
    bit record;
  } resp_t;

  logic clk = 1'b0;
  logic rst_n;
  longint cycle;
  int errors;
  string test;
  int seed;

  // knobs
  int tree_gap_pct;
  int drop_pct;
  int aw_ready_pct;
  int w_ready_pct;
  int latency_min;
  int latency_max;
  bit idle_random;
  bit tree_halts_on_stop;
  int sat_pct;
  int tree_wait_min;
  int tree_wait_max;
  longint watchdog;
  bit trace;

  logic axi_awvalid;
  logic axi_awready;
  logic [RSY_DD_AXI_IDW-1:0] axi_awid;
  logic [RSY_DD_AXI_AW-1:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_wvalid;
  logic axi_wready;
  logic [DW-1:0] axi_wdata;
  logic [RSY_DD_AXI_SW-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bvalid;
  logic axi_bready;
  logic [RSY_DD_AXI_IDW-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic job_start;
  logic job_active;
  logic job_invalid;
  logic job_stop;
  logic stop_q;
  logic [RSY_DD_STATUS_W-1:0] job_status;
  logic [RSY_DD_AXI_AW-1:0] job_out_base;
  logic [RSY_DD_PITCH_W-1:0] job_out_pitch;
  logic [RSY_DD_LEN_W-1:0] job_tout;
  logic [3:0] job_c;
  logic [RSY_DD_JTAG_W-1:0] job_tag;
  logic [RSY_DD_AXI_AW-1:0] job_desc_addr;
  logic tree_out_valid;
  logic tree_out_keep;
  logic [R*2*RSY_DD_SAMPLE_W-1:0] tree_out_data;
  logic [2*R-1:0] tree_out_sat;
  logic fetch_rows_idle;
  logic out_tree_ready;
  logic out_write_error;
  logic out_record_offer;
  logic out_done;
  logic [1:0] out_done_resp;
  logic out_writes_idle;
  logic out_wbeat;
  logic [RSY_DD_SAT_INC_W-1:0] out_sat_inc;

  // state of the running job, kept by the memory model and monitors
  job_t job;
  longint start_cycle;
  longint stop_cycle;
  longint first_pair_cycle;
  longint last_b_cycle;
  longint tree_stalls;
  bit tree_done;
  bit tree_stuck;
  bit done_seen;
  bit record_seen;
  int done_resp;
  burst_t bursts[$];
  resp_t responses[$];
  bit written[longint];
  int w_index;
  int w_beat;
  int output_bursts;
  longint output_beats;
  longint wbeat_pulses;
  longint written_sat;
  longint sat_inc_sum;
  int outstanding;
  int write_errors;
  int error_pulses;
  bit aw_hold;
  bit expect_error_pulse;
  bit stop_prev;
  bit idle_prev;
  logic [DW*2-1:0] record_expected;

  // where each start fell against the set-up of the job before it
  int setup_rows_seen;
  longint last_row_cycle;
  int race_cut;
  int race_at[3];

  always #1 clk = !clk;

  rsy_dd_out u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .axi_awvalid     (axi_awvalid),
    .axi_awready     (axi_awready),
    .axi_awid        (axi_awid),
    .axi_awaddr      (axi_awaddr),
    .axi_awlen       (axi_awlen),
    .axi_awsize      (axi_awsize),
    .axi_awburst     (axi_awburst),
    .axi_wvalid      (axi_wvalid),
    .axi_wready      (axi_wready),
    .axi_wdata       (axi_wdata),
    .axi_wstrb       (axi_wstrb),
    .axi_wlast       (axi_wlast),
    .axi_bvalid      (axi_bvalid),
    .axi_bready      (axi_bready),
    .axi_bid         (axi_bid),
    .axi_bresp       (axi_bresp),
    .job_start       (job_start),
    .job_active      (job_active),
    .job_invalid     (job_invalid),
    .job_stop        (job_stop),
    .job_status      (job_status),
    .job_out_base    (job_out_base),
    .job_out_pitch   (job_out_pitch),
    .job_tout        (job_tout),
    .job_c           (job_c),
    .job_tag         (job_tag),
    .job_desc_addr   (job_desc_addr),
    .tree_out_valid  (tree_out_valid),
    .tree_out_keep   (tree_out_keep),
    .tree_out_data   (tree_out_data),
    .tree_out_sat    (tree_out_sat),
    .fetch_rows_idle (fetch_rows_idle),
    .out_tree_ready  (out_tree_ready),
    .out_write_error (out_write_error),
    .out_record_offer(out_record_offer),
    .out_done        (out_done),
    .out_done_resp   (out_done_resp),
    .out_writes_idle (out_writes_idle),
    .out_wbeat       (out_wbeat),
    .out_sat_inc     (out_sat_inc)
  );

  function automatic logic [31:0] mix(int id, longint row, longint t);
    logic [31:0] value;
    value = 32'(row) * 32'h9e3779b1 ^ 32'(t) * 32'h85ebca6b ^ 32'(id) * 32'hc2b2ae35;
    return value ^ (value >> 15);
  endfunction

  // a saturated sample reads 65,535, and an unsaturated one may too
  function automatic bit saturated(int id, longint row, longint t);
    logic [31:0] value = mix(id + 7919, row, t);
    return int'(value[31:20]) * 100 < sat_pct * 4096;
  endfunction

  function automatic logic [15:0] sample (int id, longint row, longint t);
    logic [31:0] value = mix(id, row, t);
    if (saturated(id, row, t) || value[7:0] == 8'd0) return 16'hffff;
    return value[15:0] ^ value[31:16];
  endfunction

  function automatic int rows_of(job_t j);
    return 1 << j.c;
  endfunction

  task automatic fail(string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  // beat of output row data expected at a byte address, and its saturated samples
  function automatic bit expected_beat(longint addr, output logic [DW-1:0] data, output int sat);
    longint offset;
    longint row;
    longint row_offset;
    data = '0;
    sat = 0;
    if (addr < job.base) return 0;
    offset = addr - job.base;
    row = offset / job.pitch;
    row_offset = offset % job.pitch;
    if (row >= rows_of(job) || row_offset + BEAT_BYTES > 2 * job.tout) return 0;
    for (int i = 0; i < S; i++) begin
      data[16*i+:16] = sample (job.id, row, row_offset / 2 + i);
      sat += saturated(job.id, row, row_offset / 2 + i);
    end
    return 1;
  endfunction

  // memory side: AW, W and B
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      axi_awready <= 1'b0;
      axi_wready  <= 1'b0;
      axi_bvalid  <= 1'b0;
      axi_bresp   <= 2'b00;
      aw_hold = 0;
    end else begin
      if (job_start) begin
        start_cycle = cycle;
      end

      // address channel
      if (axi_awvalid && !aw_hold) begin
        burst_t burst;
        burst.addr = longint'(axi_awaddr);
        burst.len = int'(axi_awlen) + 1;
        burst.record = (burst.addr == job.desc);
        burst.accepted = 0;
        burst.w_done = 0;
        burst.resp = 0;
        outstanding++;
        if (outstanding > MAX_OUT) fail("too many writes outstanding");
        if (burst.record) begin
          if (record_seen) fail("second completion record");
          if (!out_record_offer) fail("record AW without out_record_offer");
          if (burst.len != RECORD_BEATS) fail("record length");
          if (outstanding != 1) fail("record while output bursts are outstanding");
          if (!idle_prev) fail("record started while row reads were outstanding");
          if (!job.invalid && !stop_prev && written.num() != rows_of(job) * job.tout / S)
            fail("record before every output beat was written");
          record_seen = 1;
          record_expected = '0;
          record_expected[31:0] = {1'b1, 28'd0, job_status};
          record_expected[63:32] = job.tag;
          record_expected[95:64] = 32'(written_sat);
          record_expected[127:96] = 32'(cycle - start_cycle);
          record_expected[159:128] = 32'(output_beats * S);
        end else begin
          if (out_record_offer) fail("out_record_offer on an output burst");
          if (job.invalid) fail("output burst of an invalid job");
          if (job_stop) fail("output AW first offered while job_stop is high");
          if ((burst.addr % 512) / BEAT_BYTES + burst.len > BB) fail("burst crosses a block");
          for (int beat = 0; beat < burst.len; beat++) begin
            logic [DW-1:0] unused_data;
            int unused_sat;
            if (!expected_beat(burst.addr + beat * BEAT_BYTES, unused_data, unused_sat))
              fail($sformatf("AW %h len %0d: beat %0d outside the job's rows", burst.addr,
                             burst.len, beat));
          end
          if (output_bursts == job.error_burst) burst.resp = 2 + $urandom_range(1);
          output_bursts++;
        end
        if (trace) begin
          $display("%0d: AW %h len %0d%0s", cycle, burst.addr, burst.len,
                   burst.record ? " record" : "");
        end
        if (axi_awid != 0 || axi_awsize != RSY_DD_AXI_SIZE || axi_awburst != RSY_DD_BURST_INCR)
          fail("AW id, size or burst");
        bursts.push_back(burst);
      end else if (out_record_offer) begin
        fail("out_record_offer without a new AW");
      end
      if (axi_awvalid && axi_awready) begin
        automatic int index = bursts.size() - 1;
        bursts[index].accepted = 1;
        if (bursts[index].w_done) schedule(index);
      end
      aw_hold = axi_awvalid && !axi_awready;

      // write data
      if (axi_wvalid && w_index >= bursts.size()) fail("W offered before its AW");
      if (axi_wvalid && axi_wready && w_index < bursts.size()) begin
        automatic longint addr = bursts[w_index].addr + w_beat * BEAT_BYTES;
        automatic bit last = (w_beat == bursts[w_index].len - 1);
        logic [DW-1:0] data;
        int sat;
        if (axi_wlast != last) fail("WLAST");
        if (axi_wstrb != '1) fail("strobes");
        if (bursts[w_index].record) begin
          if (axi_wdata != record_expected[w_beat*DW+:DW])
            fail($sformatf("record beat %0d: %h, expected %h", w_beat, axi_wdata,
                           record_expected[w_beat*DW+:DW]));
        end else begin
          output_beats++;
          if (!expected_beat(addr, data, sat))
            fail($sformatf("write outside the rows at %h", addr));
          else if (axi_wdata != data) fail($sformatf("data at %h", addr));
          written_sat += sat;
          if (written.exists(addr)) fail($sformatf("beat at %h written twice", addr));
          written[addr] = 1;
        end
        w_beat++;
        if (last) begin
          bursts[w_index].w_done = 1;
          if (bursts[w_index].accepted) schedule(w_index);
          w_index++;
          w_beat = 0;
        end
      end

      // responses
      // a burst withdrawn by a stop before its first offer leaves one busy cycle
      if (out_writes_idle != (outstanding == 0) && !(outstanding == 0 && job_stop))
        fail("out_writes_idle");
      if (expect_error_pulse != out_write_error) fail("out_write_error");
      expect_error_pulse = 0;
      if (axi_bvalid && axi_bready) begin
        automatic resp_t response = responses.pop_front();
        outstanding--;
        last_b_cycle = cycle;
        if (!response.record && response.resp >= 2) begin
          expect_error_pulse = 1;
          write_errors++;
        end
      end
      if (responses.size() > 0 && responses[0].due <= cycle + 1) begin
        axi_bvalid <= 1'b1;
        axi_bresp  <= 2'(responses[0].resp);
      end else begin
        axi_bvalid <= 1'b0;
      end

      if (out_wbeat) wbeat_pulses++;
      else if (out_sat_inc != 0) fail("out_sat_inc without out_wbeat");
      sat_inc_sum += out_sat_inc;
      if (out_write_error) error_pulses++;
      if (tree_out_valid && !out_tree_ready) tree_stalls++;
      stop_prev = job_stop;
      idle_prev = fetch_rows_idle;

      axi_awready <= ($urandom_range(99) < aw_ready_pct);
      axi_wready  <= ($urandom_range(99) < w_ready_pct);
    end
  end

  // set-up rows as the scheduler offers them, and where each start falls against the
  // set-up of the job before it: cut short, or its last row 0, 1 or 2 cycles earlier
  always @(posedge clk) begin
    if (!rst_n) begin
      setup_rows_seen = 0;
      last_row_cycle  = -100;
    end else begin
      if (u_dut.setup_valid) begin
        setup_rows_seen++;
        if (u_dut.setup_row == R - 1) last_row_cycle = cycle;
      end
      if (job_start) begin
        if (setup_rows_seen > 0 && setup_rows_seen < R) race_cut++;
        else if (cycle - last_row_cycle <= 2) race_at[cycle-last_row_cycle]++;
        setup_rows_seen = 0;
      end
    end
  end

  function automatic void schedule(int index);
    resp_t  response;
    longint due = cycle + $urandom_range(latency_max, latency_min);
    if (responses.size() > 0 && responses[$].due > due) due = responses[$].due;
    response.due = due;
    if (trace) $display("%0d: B of burst %0d due at %0d", cycle, index, due);
    response.record = bursts[index].record;
    response.resp = bursts[index].record ? (job.record_error ? 2 : 0) : bursts[index].resp;
    responses.push_back(response);
  endfunction

  // job unit: stop on a write error in its own cycle or on an abort, end the job on the record's B
  assign job_stop = stop_q || (job_active && !job.invalid && out_write_error);

  always @(posedge clk) begin
    if (rst_n && job_active) begin
      if (out_done) begin
        done_seen = 1;
        done_resp = out_done_resp;
        job_active <= 1'b0;
      end
      if (!stop_q && !job.invalid && out_write_error) begin
        stop_q     <= 1'b1;
        job_status <= RSY_DD_ST_WRITE_ERROR;
        stop_cycle = cycle;
      end
      if (!job_stop && job.stop_after >= 0 && cycle - start_cycle >= job.stop_after) begin
        stop_q     <= 1'b1;
        job_status <= RSY_DD_ST_ABORTED;
        stop_cycle = cycle;
      end
      if (idle_random) fetch_rows_idle <= tree_done ? ($urandom_range(9) == 0) : $urandom_range(1);
      else fetch_rows_idle <= 1'b1;
    end
  end

  task automatic offer(bit keep, logic [R*32-1:0] data, logic [2*R-1:0] sat);
    longint limit;
    tree_out_valid <= 1'b1;
    tree_out_keep  <= keep;
    tree_out_data  <= data;
    tree_out_sat   <= sat;
    limit = cycle + watchdog;
    do @(posedge clk); while (!out_tree_ready && cycle < limit);
    if (!out_tree_ready) begin
      fail("watchdog: the network output is never taken");
      tree_stuck = 1;
    end
    if (keep && first_pair_cycle < 0) first_pair_cycle = cycle;
    tree_out_valid <= 1'b0;
    while ($urandom_range(99) < tree_gap_pct) @(posedge clk);
  endtask

  // network output: super-groups in order, dropped pairs in between
  task automatic drive_tree();
    logic [R*32-1:0] data;
    logic [2*R-1:0] sat;
    for (int group = 0; group < rows_of(job) / R; group++) begin
      for (int t = 0; t < job.tout; t += 2) begin
        if (tree_stuck || job_stop && tree_halts_on_stop) return;
        while ($urandom_range(99) < drop_pct) offer(0, {R{$urandom()}}, (2 * R)'($urandom()));
        for (int p = 0; p < R; p++) begin
          data[p*32+:32] = {
            sample(job.id, group * R + p, t + 1), sample(job.id, group * R + p, t)
          };
          sat[2*p+:2] = {
            saturated(job.id, group * R + p, t + 1), saturated(job.id, group * R + p, t)
          };
        end
        offer(1, data, sat);
      end
      for (int i = 0; i < (1 << (LOG2R - 1)); i++) offer(0, {R{$urandom()}}, (2 * R)'($urandom()));
    end
  endtask

  task automatic run_job(job_t next);
    longint limit;
    job = next;
    bursts.delete();
    responses.delete();
    written.delete();
    w_index = 0;
    w_beat = 0;
    output_bursts = 0;
    output_beats = 0;
    wbeat_pulses = 0;
    written_sat = 0;
    sat_inc_sum = 0;
    write_errors = 0;
    error_pulses = 0;
    done_seen = 0;
    record_seen = 0;
    tree_done = 0;
    tree_stuck = 0;
    stop_cycle = -1;
    first_pair_cycle = -1;
    tree_stalls = 0;

    @(posedge clk);
    job_start <= 1'b1;
    job_active <= 1'b1;
    job_invalid <= next.invalid;
    stop_q <= 1'b0;
    job_status <= next.invalid ? RSY_DD_ST_INVALID : RSY_DD_ST_OK;
    job_out_base <= RSY_DD_AXI_AW'(next.base);
    job_out_pitch <= RSY_DD_PITCH_W'(next.pitch);
    job_tout <= RSY_DD_LEN_W'(next.tout);
    job_c <= 4'(next.c);
    job_tag <= next.tag;
    job_desc_addr <= RSY_DD_AXI_AW'(next.desc);
    @(posedge clk);
    job_start <= 1'b0;
    repeat ($urandom_range(tree_wait_max, tree_wait_min)) @(posedge clk);

    if (!next.invalid) drive_tree();
    tree_done = 1;
    limit = cycle + watchdog;
    while (!done_seen && cycle < limit) @(posedge clk);
    if (!done_seen) begin
      fail("watchdog: no completion");
      return;
    end

    if (done_resp != (next.record_error ? 2 : 0)) fail("out_done_resp");
    if (wbeat_pulses != output_beats) fail("out_wbeat count");
    if (sat_inc_sum != written_sat)
      fail($sformatf("out_sat_inc adds up to %0d for %0d saturations written", sat_inc_sum,
                     written_sat));
    if (error_pulses != write_errors) fail("out_write_error count");
    if (w_index != bursts.size()) fail("W beats missing");
    if (next.invalid && (record_expected[127:96] > 40)) fail("invalid job took over 40 cycles");
    if (!next.invalid && !job_stop && written.num() != rows_of(next) * next.tout / S)
      fail($sformatf("%0d beats written of %0d", written.num(), rows_of(next) * next.tout / S));
    $display("%s, %0d saturated, %0s, record at %0d cycles", $sformatf(
             "job %0d: C %0d T_out %0d pitch %0d, %0d bursts, %0d beats", next.id, rows_of(next),
             next.tout, next.pitch, output_bursts, output_beats), record_expected[95:64],
             job_stop ? "stopped" : "complete", record_expected[127:96]);
  endtask

  function automatic job_t make_job(int id, int c, int tout, int pad, bit aligned);
    job_t   j;
    longint row_bytes = 2 * tout;
    j.id = id;
    j.c = c;
    j.tout = tout;
    j.pitch = ((row_bytes + 63) / 64 + pad) * 64;
    if (aligned) j.pitch = (j.pitch + 511) / 512 * 512;
    j.base = (longint'($urandom_range(1 << 20)) << 12) + (aligned ? 0 : 64 * $urandom_range(7));
    j.tag = $urandom();
    j.desc = DESC_REGION + 64 * $urandom_range(1 << 16);
    j.invalid = 0;
    j.stop_after = -1;
    j.error_burst = -1;
    j.record_error = 0;
    return j;
  endfunction

  function automatic job_t random_job(int id);
    int c = LOG2R + $urandom_range(2);
    int tout = S * $urandom_range(1, 24);
    return make_job(id, c, tout, $urandom_range(9), $urandom_range(3) == 0);
  endfunction

  initial begin
    job_t j;
    real  rate;
    int   jobs;

    if (!$value$plusargs("TEST=%s", test)) test = "basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    trace = $test$plusargs("TRACE");
    tree_gap_pct = 10;
    drop_pct = 5;
    aw_ready_pct = 80;
    w_ready_pct = 85;
    latency_min = 5;
    latency_max = 60;
    idle_random = 0;
    tree_halts_on_stop = 0;
    sat_pct = 25;
    tree_wait_min = 20;
    tree_wait_max = 40;
    watchdog = WATCHDOG;
    race_cut = 0;
    race_at = '{default: 0};
    jobs = 4;
    case (test)
      "stall": begin
        tree_gap_pct = 30;
        drop_pct = 20;
        aw_ready_pct = 30;
        w_ready_pct = 40;
        latency_max = 400;
      end
      "rate", "rate_stagger", "rate_pitch": begin
        tree_gap_pct = 0;
        drop_pct = 0;
        aw_ready_pct = 100;
        w_ready_pct = 100;
        latency_min = 200;
        latency_max = 450;
      end
      "idle": idle_random = 1;
      "stop_saturation": sat_pct = 100;
      default: ;
    endcase

    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    job_start = 1'b0;
    job_active = 1'b0;
    job_invalid = 1'b0;
    stop_q = 1'b0;
    job_status = '0;
    job_out_base = '0;
    job_out_pitch = '0;
    job_tout = '0;
    job_c = '0;
    job_tag = '0;
    job_desc_addr = '0;
    tree_out_valid = 1'b0;
    tree_out_keep = 1'b0;
    tree_out_data = '0;
    tree_out_sat = '0;
    fetch_rows_idle = 1'b1;
    axi_bid = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    case (test)
      "basic": begin
        run_job(make_job(1, LOG2R + 1, 8 * S, 0, 1));
        run_job(make_job(2, LOG2R, 3 * S, 0, 0));
        run_job(make_job(3, LOG2R + 2, 20 * S, 3, 0));
      end
      "stagger", "stall", "idle": begin
        for (int i = 0; i < jobs + 2; i++) run_job(random_job(i + 1));
        run_job(make_job(20, LOG2R, S, 0, 0));
        run_job(make_job(21, LOG2R + 1, S, 1, 0));
      end
      "invalid": begin
        j = random_job(1);
        j.invalid = 1;
        run_job(j);
        run_job(random_job(2));
        j = random_job(3);
        j.invalid = 1;
        j.record_error = 1;
        run_job(j);
      end
      "error": begin
        for (int i = 0; i < jobs; i++) begin
          j = make_job(i + 1, LOG2R + 2, 16 * S, $urandom_range(3), i[0]);
          j.error_burst = $urandom_range(40);
          j.record_error = (i == 2);
          tree_halts_on_stop = i[1];
          run_job(j);
        end
        run_job(random_job(9));
      end
      "abort": begin
        for (int i = 0; i < jobs + 2; i++) begin
          j = make_job(i + 1, LOG2R + 2, 24 * S, $urandom_range(5), 0);
          j.stop_after = $urandom_range(1500, 10);
          tree_halts_on_stop = i[0];
          run_job(j);
        end
        run_job(random_job(9));
      end
      "stop_saturation": begin
        // every sample saturated, stopped by an abort or by an early write error
        latency_min = 40;
        latency_max = 80;
        for (int i = 0; i < jobs; i++) begin
          j = make_job(i + 1, LOG2R + 2, 32 * S, $urandom_range(3), i[0]);
          if (i[1]) j.stop_after = $urandom_range(1500, 300);
          else j.error_burst = $urandom_range(8);
          run_job(j);
        end
        run_job(make_job(9, LOG2R + 1, 8 * S, 0, 1));
      end
      "start_race": begin
        // short jobs, invalid or aborted at once, whose completion B returns after 0 to 2R + 8
        // cycles, each followed at once by a job whose network offers from its first cycle
        aw_ready_pct = 100;
        w_ready_pct = 100;
        tree_wait_min = 0;
        tree_wait_max = 0;
        tree_halts_on_stop = 1;
        watchdog = RACE_WATCHDOG;
        for (int latency = 0; latency <= 2 * R + 8; latency++) begin
          for (int kind = 0; kind < 2; kind++) begin
            j = make_job(4 * latency + 2 * kind + 1, LOG2R + 1, 2 * S, $urandom_range(3), 0);
            if (kind == 0) j.invalid = 1;
            else j.stop_after = 2;
            latency_min = latency;
            latency_max = latency;
            run_job(j);
            latency_min = 5;
            latency_max = 60;
            run_job(make_job(4 * latency + 2 * kind + 2, LOG2R + $urandom_range(1),
                             S * $urandom_range(1, 3), $urandom_range(3), 0));
          end
        end
        $display("starts: %0d cut the set-up before, %0d, %0d and %0d came 0, 1 and 2 cycles after its last row",
                 race_cut, race_at[0], race_at[1], race_at[2]);
        if (race_cut == 0 || race_at[0] == 0 || race_at[1] == 0 || race_at[2] == 0)
          fail("the starts missed a place against the set-up before");
      end
      "rate", "rate_stagger": begin
        j = make_job(1, 8, 4096, test == "rate" ? 0 : 1, test == "rate");
        run_job(j);
        rate = real'(longint'(rows_of(j)) * j.tout) / real'(last_b_cycle - first_pair_cycle) /
          real'(2 * R);
        $display("rate: %0d samples in %0d cycles from the first pair to the last B, %.3f of 2R,",
                 rows_of(j) * j.tout, last_b_cycle - first_pair_cycle, rate);
        $display("      network stalled %0d cycles", tree_stalls);
        if (rate < 0.90) fail($sformatf("rate %.3f below 0.90", rate));
      end
      "rate_pitch": begin
        // one job for each pitch residue modulo 512 bytes
        for (int pad = 0; pad < 8; pad++) begin
          j = make_job(pad + 1, 8, 4096, pad, 0);
          run_job(j);
          rate = real'(longint'(rows_of(j)) * j.tout) / real'(last_b_cycle - first_pair_cycle) /
            real'(2 * R);
          $display("rate_pitch: pitch %0d mod 512, %.3f of 2R, network stalled %0d cycles",
                   j.pitch % 512, rate, tree_stalls);
          if (rate < 0.90)
            fail($sformatf("pitch %0d mod 512: rate %.3f below 0.90", j.pitch % 512, rate));
        end
      end
      "reset": begin
        j = make_job(1, LOG2R + 2, 16 * S, 2, 0);
        fork
          run_job(j);
          begin
            repeat ($urandom_range(900, 300)) @(posedge clk);
          end
        join_any
        disable fork;
        rst_n <= 1'b0;
        job_active <= 1'b0;
        stop_q <= 1'b0;
        tree_out_valid <= 1'b0;
        repeat (3) @(posedge clk);
        bursts.delete();
        responses.delete();
        outstanding = 0;
        rst_n <= 1'b1;
        repeat (3) @(posedge clk);
        run_job(random_job(2));
        run_job(random_job(3));
      end
      default: fail({"unknown test ", test});
    endcase

    repeat (10) @(posedge clk);
    if (errors == 0) $display("TEST %s PASS", test);
    else $display("TEST %s FAIL with %0d errors", test, errors);
    $finish;
  end

endmodule

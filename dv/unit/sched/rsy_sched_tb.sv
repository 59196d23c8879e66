module rsy_sched_tb;
  `include "rsy_params.vh"

  localparam int QN = RSY_QUEUES;
  localparam int QW = RSY_QW;
  localparam int JS = RSY_JOB_SLOTS;
  localparam int LV = RSY_LEVELS;
  localparam int AW = RSY_AXI_AW;
  localparam int NW = RSY_NBINS_W;
  localparam int TW = LV * RSY_THR_W;
  localparam int DBW = RSY_AXI_DW;
  localparam int BEATS = RSY_DESC_BEATS;
  localparam int B = RSY_BEAT_BINS;
  localparam longint MAX_BINS = 64'd1 << RSY_BIN_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // register side
  logic [QN-1:0] cand_q_enable;
  logic [QN-1:0] cand_q_drain;
  logic [QN-1:0] cand_q_abort;
  logic [QN-1:0] cand_q_ring_reset;
  logic [QN*AW-1:0] cand_q_desc_base;
  logic [QN*RSY_DSIZE_W-1:0] cand_q_desc_size;
  logic [QN*RSY_DPTR_W-1:0] cand_q_desc_tail;
  logic [QN*RSY_QUANTUM_W-1:0] cand_q_quantum;
  logic [QN*RSY_QUOTA_W-1:0] cand_q_quota;
  logic [QN-1:0] cand_q_quota_fits;
  logic [QN-1:0] cand_q_reserve_ok;
  logic [QN-1:0] cand_q_halt;

  logic [QN-1:0] sched_q_idle;
  logic [QN-1:0] sched_q_busy;
  logic [QN-1:0] sched_q_drained;
  logic [QN-1:0] sched_q_abort_done;
  logic [QN-1:0] sched_q_desc_error;

  logic sched_ar_valid;
  logic [RSY_AXI_IDW-1:0] sched_ar_id;
  logic [AW-1:0] sched_ar_addr;
  logic [7:0] sched_ar_len;
  logic pref_sched_ar_ready;
  logic rtn_desc_valid;
  logic [QW-1:0] rtn_desc_queue;
  logic [DBW-1:0] rtn_desc_data;
  logic rtn_desc_last;
  logic rtn_desc_error;

  logic sched_disp_valid;
  logic sched_disp_slot;
  logic [QW-1:0] sched_disp_queue;
  logic [RSY_QUOTA_W-1:0] sched_disp_quota;
  logic [JS-1:0] sched_slot_valid;
  logic [JS*QW-1:0] sched_slot_queue;
  logic [JS*NW-1:0] sched_slot_nbins;
  logic [JS*AW-1:0] sched_slot_addr;
  logic [JS*RSY_WIN_W-1:0] sched_slot_window;
  logic [JS*TW-1:0] sched_slot_thresh;
  logic [JS*RSY_QUOTA_W-1:0] sched_slot_quota;
  logic [JS*RSY_BEAM_W-1:0] sched_slot_beam;
  logic [JS*RSY_DM_W-1:0] sched_slot_dm;
  logic [JS*RSY_JTAG_W-1:0] sched_slot_tag;
  logic [JS*AW-1:0] sched_slot_desc_addr;
  logic [JS-1:0] sched_slot_invalid;
  logic [JS-1:0] sched_slot_abort;
  logic [JS-1:0] sched_slot_fail;
  logic [JS-1:0] sched_slot_kill;
  logic [JS-1:0] rtn_fail_set;
  logic [JS-1:0] pref_job_idle;
  logic [JS-1:0] cand_job_done;
  logic lkp_charge_valid;
  logic lkp_charge_slot;
  logic [RSY_CHARGE_W-1:0] lkp_charge_cycles;

  rsy_sched dut (.*);

  // descriptor model
  typedef struct {
    longint addr;
    int nbins;
    int window;
    int beam;
    int dm;
    int tag;
    int thresh[8];
  } desc_t;

  desc_t ring[QN][$];
  int disp_count[QN];
  int tail[QN];
  longint base[QN];
  int size_log2[QN];
  int quota[QN];

  bit [31:0] mem[longint];
  int err_beat[longint];

  int errors = 0;
  int checks = 0;

  task automatic fail(string msg);
    errors++;
    $error("%0t %s", $time, msg);
  endtask

  task automatic check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  function automatic longint slot_addr(int q, int index);
    return base[q] + 64 * (index % (1 << size_log2[q]));
  endfunction

  function automatic bit desc_valid(desc_t d, bit fits);
    bit ok;
    ok = (d.addr % 256 == 0) && (d.nbins % B == 0) && (d.nbins >= B) && (d.nbins <= MAX_BINS);
    ok = ok && d.window >= 1 && d.window <= 8 && fits;
    return ok;
  endfunction

  function automatic desc_t make_desc(int q, int nbins);
    desc_t d;
    d.addr = (longint'($urandom_range(1, 255)) << 32) | (longint'($urandom) & 64'hffff_ff00);
    d.nbins = nbins;
    d.window = $urandom_range(1, 8);
    d.beam = $urandom & 16'hffff;
    d.dm = $urandom & 16'hffff;
    d.tag = $urandom;
    for (int l = 0; l < 8; l++) d.thresh[l] = $urandom & 24'hffffff;
    return d;
  endfunction

  task automatic store_desc(int q, int index, desc_t d);
    longint a;
    a = slot_addr(q, index) / 4;
    for (int w = 0; w < 16; w++) mem[a+w] = $urandom;
    mem[a+0] = d.addr[31:0];
    mem[a+1] = {$urandom_range(0, 255) << 8} | d.addr[39:32];
    mem[a+2] = (32'($urandom_range(0, 255)) << 24) | d.nbins[23:0];
    mem[a+3] = (32'($urandom) & 32'hffff_fff0) | d.window[3:0];
    mem[a+4] = {d.dm[15:0], d.beam[15:0]};
    mem[a+5] = d.tag;
    for (int l = 0; l < LV; l++) mem[a+6+l] = (32'($urandom_range(0, 255)) << 24) | d.thresh[l][23:0];
  endtask

  // post descriptors and ring the doorbell
  task automatic post(int q, desc_t d);
    int index;
    index = ring[q].size();
    ring[q].push_back(d);
    store_desc(q, index, d);
    tail[q] = (tail[q] + 1) & 16'hffff;
    cand_q_desc_tail[q*16+:16] = tail[q][15:0];
  endtask

  task automatic post_room(int q, desc_t d);
    while (ring[q].size() - disp_count[q] >= (1 << size_log2[q])) @(negedge clk);
    post(q, d);
  endtask

  // backlog posted in the background as ring slots are dispatched
  int backlog[QN];
  int backlog_bins[QN];

  task automatic post_many(int q, int count, int nbins);
    backlog_bins[q] = nbins;
    backlog[q] += count;
    @(negedge clk);
  endtask

  always @(negedge clk) begin
    for (int q = 0; q < QN; q++) begin
      if (rst_n && backlog[q] > 0 && ring[q].size() - disp_count[q] < (1 << size_log2[q])) begin
        post(q, make_desc(q, backlog_bins[q]));
        backlog[q]--;
      end
    end
  end

  task automatic ring_reset(int q);
    @(negedge clk);
    ring[q].delete();
    backlog[q] = 0;
    disp_count[q] = 0;
    tail[q] = 0;
    cand_q_desc_tail[q*16+:16] = '0;
    cand_q_ring_reset[q] = 1'b1;
    @(negedge clk);
    cand_q_ring_reset[q] = 1'b0;
  endtask

  task automatic abort(int q, bit enable_after);
    cand_q_abort[q] = 1'b1;
    cand_q_enable[q] = enable_after;
    @(negedge clk);
    cand_q_abort[q] = 1'b0;
  endtask

  // AR acceptance and descriptor returns, one read per queue
  bit [QN-1:0] rd_active = '0;
  longint rd_addr[QN];
  longint rd_due[QN];
  int rd_beat[QN];
  int ar_ready_pct = 80;
  int lat_min = 2;
  int lat_max = 12;
  bit [QN-1:0] hold_return = '0;
  int outstanding[QN];
  longint cycle = 0;
  int expected_fetch[QN];

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (!rst_n) pref_sched_ar_ready <= 1'b0;
    else pref_sched_ar_ready <= ($urandom_range(1, 100) <= ar_ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && sched_ar_valid && pref_sched_ar_ready) begin
      int q;
      q = sched_ar_id - 64;
      check(sched_ar_id >= 64 && q < QN, $sformatf("AR id %0d", sched_ar_id));
      check(sched_ar_len == BEATS - 1, "AR len");
      check(outstanding[q] == 0, $sformatf("second descriptor read of queue %0d", q));
      check(sched_ar_addr == slot_addr(q, expected_fetch[q]),
            $sformatf("queue %0d read address %h, expected index %0d at %h", q, sched_ar_addr,
                      expected_fetch[q], slot_addr(q, expected_fetch[q])));
      outstanding[q]++;
      rd_active[q] = 1'b1;
      rd_addr[q] = sched_ar_addr;
      rd_due[q] = cycle + $urandom_range(lat_min, lat_max);
      rd_beat[q] = 0;
    end
  end

  always @(negedge clk) begin
    int pick[$];
    rtn_desc_valid <= 1'b0;
    rtn_desc_last <= 1'b0;
    rtn_desc_error <= 1'b0;
    rtn_desc_queue <= '0;
    rtn_desc_data <= '0;
    pick.delete();
    for (int q = 0; q < QN; q++) begin
      if (rd_active[q] && rd_due[q] <= cycle && !hold_return[q]) pick.push_back(q);
    end
    if (rst_n && pick.size() > 0 && $urandom_range(0, 3) != 0) begin
      int q;
      longint a;
      bit [DBW-1:0] data;
      q = pick[$urandom_range(0, pick.size() - 1)];
      a = rd_addr[q] / 4 + rd_beat[q] * (DBW / 32);
      for (int w = 0; w < DBW / 32; w++) data[w*32+:32] = mem.exists(a + w) ? mem[a+w] : 32'hdead_beef;
      rtn_desc_valid <= 1'b1;
      rtn_desc_queue <= q[QW-1:0];
      rtn_desc_data <= data;
      rtn_desc_last <= (rd_beat[q] == BEATS - 1);
      rtn_desc_error <= err_beat.exists(rd_addr[q]) && err_beat[rd_addr[q]] == rd_beat[q];
      if (rd_beat[q] == BEATS - 1) begin
        outstanding[q]--;
        rd_active[q] = 1'b0;
      end else begin
        rd_beat[q]++;
      end
    end
  end

  // job slots: completion model
  int job_base = 40;
  int job_scale = 16;
  int charge_cycles[QN];
  bit hold_jobs = 1'b0;
  bit [JS-1:0] job_live = '0;
  int job_left[JS];
  int job_queue[JS];
  bit [JS-1:0] done_sent = '0;
  int idle_delay[JS];
  int idle_late[JS];
  bit [JS-1:0] charge_sent = '0;
  bit [JS-1:0] fail_request = '0;
  bit extra_charge_valid = 1'b0;
  logic extra_charge_slot;
  logic [RSY_CHARGE_W-1:0] extra_charge_cycles;
  // jobs ended by the test alone: no automatic charge or done, the job idle at once
  bit manual_jobs = 1'b0;
  bit [JS-1:0] done_request = '0;
  int disp_log[$];
  int disp_bins[$];
  int disp_slot_expected = 0;
  int in_slot[QN];

  // slot snapshot for the constancy check
  logic [JS*AW-1:0] snap_addr;
  logic [JS*TW-1:0] snap_thresh;
  logic [JS*RSY_JTAG_W-1:0] snap_tag;
  logic [JS*NW-1:0] snap_nbins;
  bit [JS-1:0] slot_expected = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_live <= '0;
    end else begin
      if (sched_disp_valid) begin
        int q, s, index;
        desc_t d;
        bit valid;
        q = sched_disp_queue;
        s = sched_disp_slot;
        index = disp_count[q];
        check(s == disp_slot_expected, "slot alternation");
        check(!job_live[s], $sformatf("dispatch into live slot %0d", s));
        check(index < ring[q].size(), $sformatf("queue %0d dispatched past its tail", q));
        if (index < ring[q].size()) begin
          d = ring[q][index];
          valid = desc_valid(d, cand_q_quota_fits[q]);
          check(sched_slot_valid[s], "slot valid at dispatch");
          check(sched_slot_queue[s*QW+:QW] == q, "slot queue");
          check(sched_slot_invalid[s] == !valid,
                $sformatf("queue %0d index %0d invalid flag %0d expected %0d", q, index,
                          sched_slot_invalid[s], !valid));
          check(sched_slot_nbins[s*NW+:NW] == (valid ? d.nbins : 0), "slot nbins");
          check(sched_slot_quota[s*RSY_QUOTA_W+:RSY_QUOTA_W] == (valid ? quota[q] : 0), "slot quota");
          check(sched_disp_quota == (valid ? quota[q] : 0), "dispatch quota");
          check(sched_slot_addr[s*AW+:AW] == d.addr, "slot spectrum address");
          check(sched_slot_window[s*4+:4] == d.window[3:0], "slot window");
          check(sched_slot_beam[s*16+:16] == d.beam[15:0], "slot beam");
          check(sched_slot_dm[s*16+:16] == d.dm[15:0], "slot dm");
          check(sched_slot_tag[s*32+:32] == d.tag, "slot tag");
          check(sched_slot_desc_addr[s*AW+:AW] == slot_addr(q, index), "slot descriptor address");
          for (int l = 0; l < LV; l++) begin
            check(sched_slot_thresh[(s*LV+l)*24+:24] == d.thresh[l][23:0],
                  $sformatf("slot threshold level %0d", l + 1));
          end
          check(!sched_slot_abort[s] && !sched_slot_fail[s] && !sched_slot_kill[s], "fresh slot kill");
        end
        disp_count[q]++;
        expected_fetch[q] = disp_count[q];
        disp_log.push_back(q);
        disp_bins.push_back(sched_slot_nbins[s*NW+:NW]);
        disp_slot_expected <= 1 - s;
        job_live[s] <= 1'b1;
        job_queue[s] = q;
        in_slot[q]++;
        job_left[s] = job_base + sched_slot_nbins[s*NW+:NW] / job_scale;
        done_sent[s] = 1'b0;
        charge_sent[s] = 1'b0;
        idle_delay[s] = $urandom_range(0, 3);
        // bursts of a job may still be returning after its completion
        idle_late[s] = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 6) : 0;
        snap_addr[s*AW+:AW] <= sched_slot_addr[s*AW+:AW];
        snap_thresh[s*TW+:TW] <= sched_slot_thresh[s*TW+:TW];
        snap_tag[s*32+:32] <= sched_slot_tag[s*32+:32];
        snap_nbins[s*NW+:NW] <= sched_slot_nbins[s*NW+:NW];
      end

      for (int s = 0; s < JS; s++) begin
        if (job_live[s] && !(sched_disp_valid && sched_disp_slot == s)) begin
          check(sched_slot_valid[s], $sformatf("slot %0d dropped its job", s));
          check(sched_slot_addr[s*AW+:AW] == snap_addr[s*AW+:AW] &&
                sched_slot_thresh[s*TW+:TW] == snap_thresh[s*TW+:TW] &&
                sched_slot_tag[s*32+:32] == snap_tag[s*32+:32] &&
                sched_slot_nbins[s*NW+:NW] == snap_nbins[s*NW+:NW],
                $sformatf("slot %0d fields changed while valid", s));
          if (!hold_jobs && job_left[s] > 0) job_left[s]--;
          if (done_sent[s] && pref_job_idle[s]) begin
            job_live[s] <= 1'b0;
            in_slot[job_queue[s]]--;
          end
        end else if (!job_live[s] && !(sched_disp_valid && sched_disp_slot == s)) begin
          check(!sched_slot_valid[s], $sformatf("slot %0d valid without a job", s));
        end
      end
    end
  end

  // done, idle, charge and fail pulses
  always @(negedge clk) begin
    if (extra_charge_valid) begin
      lkp_charge_valid <= 1'b1;
      lkp_charge_slot <= extra_charge_slot;
      lkp_charge_cycles <= extra_charge_cycles;
      extra_charge_valid = 1'b0;
      cand_job_done <= '0;
      rtn_fail_set <= '0;
    end else begin
    cand_job_done <= '0;
    lkp_charge_valid <= 1'b0;
    lkp_charge_slot <= 1'b0;
    lkp_charge_cycles <= '0;
    rtn_fail_set <= '0;
    for (int s = 0; s < JS; s++) begin
      if (!job_live[s]) begin
        pref_job_idle[s] <= 1'b1;
      end else begin
        if (job_left[s] > idle_delay[s] || (done_sent[s] && idle_late[s] > 0)) begin
          pref_job_idle[s] <= 1'b0;
        end else begin
          pref_job_idle[s] <= 1'b1;
        end
        if (done_sent[s] && idle_late[s] > 0) idle_late[s]--;
        if (manual_jobs) begin
          pref_job_idle[s] <= 1'b1;
        end
        if (job_left[s] == 0 && !done_sent[s] && !manual_jobs) begin
          cand_job_done[s] <= 1'b1;
          done_sent[s] = 1'b1;
        end
        if (job_left[s] <= 2 && !charge_sent[s] && !lkp_charge_valid && !manual_jobs) begin
          lkp_charge_valid <= 1'b1;
          lkp_charge_slot <= s[0];
          lkp_charge_cycles <= charge_cycles[job_queue[s]][RSY_CHARGE_W-1:0];
          charge_sent[s] = 1'b1;
        end
        if (fail_request[s]) begin
          rtn_fail_set[s] <= 1'b1;
          fail_request[s] = 1'b0;
        end
      end
    end
    end
    for (int s = 0; s < JS; s++) begin
      if (done_request[s] && job_live[s]) begin
        cand_job_done[s] <= 1'b1;
        done_sent[s] = 1'b1;
        done_request[s] = 1'b0;
      end
    end
  end

  // status checks against the model
  bit [QN-1:0] abort_wait = '0;
  int abort_done_count[QN];
  int desc_error_count[QN];

  function automatic int jobs_of(int q);
    int count;
    count = (sched_disp_valid && sched_disp_queue == q) ? 1 : 0;
    for (int s = 0; s < JS; s++) if (job_live[s] && job_queue[s] == q) count++;
    return count;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < QN; q++) begin
        if (sched_q_idle[q]) begin
          check(outstanding[q] == 0 && jobs_of(q) == 0, $sformatf("queue %0d idle while busy", q));
        end
        check(sched_q_busy[q] == !sched_q_idle[q], "busy is not idle");
        check(sched_q_drained[q] == (cand_q_drain[q] && jobs_of(q) == 0),
              $sformatf("queue %0d drained %0d", q, sched_q_drained[q]));
        if (sched_q_abort_done[q]) begin
          check(abort_wait[q] && outstanding[q] == 0 && jobs_of(q) == 0,
                $sformatf("queue %0d abort done too early", q));
          abort_wait[q] = 1'b0;
          abort_done_count[q]++;
        end
        if (cand_q_abort[q]) abort_wait[q] = 1'b1;
        if (sched_q_desc_error[q]) desc_error_count[q]++;
      end
    end
  end

  // helpers
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_dispatches(int n, int limit);
    int start;
    start = disp_log.size();
    for (int i = 0; i < limit && disp_log.size() < start + n; i++) @(negedge clk);
    check(disp_log.size() >= start + n, $sformatf("only %0d of %0d dispatches", disp_log.size() - start, n));
  endtask

  task automatic wait_held(int q, int limit);
    int i;
    for (i = 0; i < limit && !dut.q_held[q]; i++) @(negedge clk);
    check(dut.q_held[q], $sformatf("queue %0d holds no descriptor", q));
  endtask

  task automatic set_queue(int q, int quantum_bins, int quota_records);
    cand_q_quantum[q*24+:24] = quantum_bins[23:0];
    quota[q] = quota_records;
    cand_q_quota[q*24+:24] = quota_records[23:0];
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    cand_q_enable = '0;
    cand_q_drain = '0;
    cand_q_abort = '0;
    cand_q_ring_reset = '0;
    cand_q_desc_tail = '0;
    cand_q_quota_fits = '1;
    cand_q_reserve_ok = '1;
    cand_q_halt = '0;
    hold_return = '0;
    hold_jobs = 1'b0;
    rd_active = '0;
    err_beat.delete();
    disp_log.delete();
    disp_bins.delete();
    disp_slot_expected = 0;
    for (int q = 0; q < QN; q++) begin
      ring[q].delete();
      backlog[q] = 0;
      disp_count[q] = 0;
      expected_fetch[q] = 0;
      tail[q] = 0;
      outstanding[q] = 0;
      in_slot[q] = 0;
      charge_cycles[q] = 0;
      abort_done_count[q] = 0;
      desc_error_count[q] = 0;
      base[q] = (longint'(q + 1) << 32) | (longint'(q) << 20);
      size_log2[q] = 4 + (q % 3);
      cand_q_desc_base[q*AW+:AW] = base[q][AW-1:0];
      cand_q_desc_size[q*4+:4] = size_log2[q][3:0];
      set_queue(q, 4096, 64 + q);
    end
    abort_wait = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // shares of bins over a window of dispatches
  task automatic check_shares(int first, int count, real weight[QN], string name);
    longint queue_bins[QN];
    longint total;
    total = 0;
    for (int q = 0; q < QN; q++) queue_bins[q] = 0;
    for (int i = first; i < first + count; i++) begin
      queue_bins[disp_log[i]] += disp_bins[i];
      total += disp_bins[i];
    end
    for (int q = 0; q < QN; q++) begin
      real share;
      share = real'(queue_bins[q]) / real'(total);
      $display("%s: queue %0d share %0.4f target %0.4f", name, q, share, weight[q]);
      check(share >= weight[q] - 0.02 && share <= weight[q] + 0.02,
            $sformatf("%s: queue %0d share %0.4f, target %0.4f", name, q, share, weight[q]));
    end
  endtask

  // wait bound: between two dispatches of q no other queue dispatches twice
  task automatic check_bound(int first, int last, int q, string name);
    int seen[QN];
    int prev;
    prev = -1;
    for (int i = first; i < last; i++) begin
      if (disp_log[i] == q) begin
        if (prev >= 0) begin
          for (int p = 0; p < QN; p++) check(seen[p] <= 1, $sformatf("%s: queue %0d dispatched %0d times between two of queue %0d", name, p, seen[p], q));
        end
        prev = i;
        for (int p = 0; p < QN; p++) seen[p] = 0;
      end else begin
        seen[disp_log[i]]++;
      end
    end
  endtask

  // all queues backlogged, drained until every head is held, then released
  task automatic start_backlogged(int count, int nbins[QN]);
    for (int q = 0; q < QN; q++) post_many(q, count, nbins[q]);
    cand_q_drain = '1;
    cand_q_enable = '1;
    for (int q = 0; q < QN; q++) wait_held(q, 200);
    cand_q_drain = '0;
  endtask

  // tests
  task automatic test_fetch_validation();
    desc_t d;
    int q;
    int kinds;
    $display("test: fetch and validation");
    q = 1;
    kinds = 0;
    set_queue(q, 1 << 23, 77);
    cand_q_enable[q] = 1'b1;
    d = make_desc(q, B);           post(q, d);
    d = make_desc(q, MAX_BINS);    post(q, d);
    d = make_desc(q, 4 * B);       d.addr = d.addr | 64'h80; post(q, d);
    d = make_desc(q, B + B / 2);   post(q, d);
    d = make_desc(q, 0);           post(q, d);
    d = make_desc(q, MAX_BINS + B); post(q, d);
    d = make_desc(q, 2 * B);       d.window = 0; post(q, d);
    d = make_desc(q, 2 * B);       d.window = 9; post(q, d);
    d = make_desc(q, 2 * B);       d.window = 8; post(q, d);
    d = make_desc(q, 2 * B);       d.window = 15; post(q, d);
    // ring wraps for every size used
    for (int i = 0; i < (1 << size_log2[q]) + 3; i++) begin
      d = make_desc(q, B * $urandom_range(1, 64));
      post_room(q, d);
    end
    for (int i = 0; i < 20000 && disp_count[q] < ring[q].size(); i++) @(negedge clk);
    check(disp_count[q] == ring[q].size(), "every descriptor dispatched");

    // quota larger than the ring: dispatched as invalid even with no reservation
    $display("test: quota fit and reserve");
    cand_q_quota_fits[q] = 1'b0;
    cand_q_reserve_ok[q] = 1'b0;
    post_many(q, 3, 8 * B);
    wait_dispatches(3, 2000);
    cand_q_quota_fits[q] = 1'b1;
    post_many(q, 1, 8 * B);
    wait_cycles(300);
    check(disp_count[q] == ring[q].size() - 1, "reserve_ok low must block a valid descriptor");
    cand_q_reserve_ok[q] = 1'b1;
    wait_dispatches(1, 2000);
    wait_cycles(200);
  endtask

  task automatic test_fair_weights();
    real weight[QN];
    int nbins[QN];
    int unit;
    int first;
    $display("test: shares with unequal quanta");
    unit = 4096;
    for (int q = 0; q < QN; q++) begin
      int w;
      if (QN == 8) w = (q == 0) ? 4 : (q < 6 ? 2 : 1);
      else w = (q == 0) ? 4 : (q == 1 ? 2 : 1);
      weight[q] = w;
      nbins[q] = unit;
    end
    begin
      real sum;
      sum = 0;
      for (int q = 0; q < QN; q++) sum += weight[q];
      for (int q = 0; q < QN; q++) begin
        set_queue(q, int'(unit * weight[q] / 4), 10);
        weight[q] = weight[q] / sum;
      end
    end
    start_backlogged(48, nbins);
    wait_dispatches(16 + 64, 200000);
    first = 16;
    check_shares(first, 64, weight, "weights");
    check_bound(0, disp_log.size(), 0, "weights");
  endtask

  task automatic test_fair_sizes();
    real weight[QN];
    int nbins[QN];
    $display("test: shares with mixed spectrum sizes");
    for (int q = 0; q < QN; q++) begin
      nbins[q] = (q % 2 == 0) ? 1024 : 2048;
      set_queue(q, 1024, 10);
      weight[q] = 1.0 / QN;
    end
    start_backlogged(40, nbins);
    wait_dispatches(16 + 64, 200000);
    check_shares(16, 64, weight, "sizes");
    for (int q = 0; q < QN; q += 2) check_bound(0, disp_log.size(), q, "sizes");
  endtask

  task automatic test_blocked_release();
    real weight[QN];
    int nbins[QN];
    int released;
    int others;
    $display("test: queue blocked by its candidate ring, then released");
    for (int q = 0; q < QN; q++) begin
      nbins[q] = 2048;
      set_queue(q, 2048, 10);
      weight[q] = 1.0 / QN;
    end
    cand_q_reserve_ok[0] = 1'b0;
    start_backlogged(40, nbins);
    wait_dispatches(6 * QN, 200000);
    check(disp_count[0] == 0, "blocked queue was dispatched");
    released = disp_log.size();
    cand_q_reserve_ok[0] = 1'b1;
    wait_dispatches(72, 200000);
    // no catch-up burst: dispatched within one round and then at its share
    others = 0;
    for (int i = released; i < disp_log.size() && disp_log[i] != 0; i++) others++;
    check(others <= QN, $sformatf("released queue waited %0d dispatches", others));
    check_shares(released + QN, 64, weight, "released");
    check_bound(released, disp_log.size(), 0, "released");
  endtask

  task automatic test_charges();
    int nbins[QN];
    int count;
    int gap;
    $display("test: charges and deficit saturation");
    for (int q = 0; q < QN; q++) begin
      nbins[q] = 1024;
      set_queue(q, 1024, 10);
    end
    // one queue pays three quanta after each job, so it runs one round in four
    charge_cycles[0] = 3 * 1024;
    start_backlogged(40, nbins);
    wait_dispatches(20 * QN, 400000);
    count = 0;
    for (int i = 2 * QN; i < disp_log.size(); i++) if (disp_log[i] == 0) count++;
    gap = disp_log.size() - 2 * QN;
    // one dispatch of queue 0 per four rounds, each round one dispatch of every other queue
    $display("charges: queue 0 took %0d of %0d dispatches, expected %0.2f", count, gap,
             real'(gap) / real'(4 * (QN - 1) + 1));
    check(real'(count) <= real'(gap) / real'(4 * (QN - 1) + 1) + 1.5 &&
          real'(count) >= real'(gap) / real'(4 * (QN - 1) + 1) - 1.5,
          $sformatf("charged queue took %0d of %0d", count, gap));
  endtask

  task automatic test_saturation();
    int nbins[QN];
    int start;
    int others;
    int s0;
    logic [RSY_DEFICIT_W-1:0] value;
    $display("test: deficit ceiling and floor");
    for (int q = 0; q < QN; q++) begin
      nbins[q] = 1024;
      set_queue(q, 1024, 10);
    end
    // ceiling: a quantum far above the spectrum fills up to quantum + 2^23
    set_queue(0, 24'hffffff, 10);
    nbins[0] = B;
    start_backlogged(30, nbins);
    for (int i = 0; i < 100000 && disp_count[0] < 6; i++) @(negedge clk);
    value = dut.q_deficit[RSY_DEFICIT_W-1:0];
    check(value == 26'hffffff + 26'h800000 - B,
          $sformatf("queue 0 deficit %0d at the ceiling", $signed(value)));

    // floor: four full charges against one job reach -2^25 from the ceiling
    set_queue(0, 1 << 23, 10);
    hold_jobs = 1'b1;
    for (int i = 0; i < 100000 && !(job_live[0] && job_queue[0] == 0 || job_live[1] && job_queue[1] == 0); i++)
      @(negedge clk);
    s0 = (job_live[0] && job_queue[0] == 0) ? 0 : 1;
    cand_q_drain[0] = 1'b1;
    for (int k = 0; k < 4; k++) begin
      extra_charge_slot = s0[0];
      extra_charge_cycles = 24'hffffff;
      extra_charge_valid = 1'b1;
      wait_cycles(12);
    end
    value = dut.q_deficit[RSY_DEFICIT_W-1:0];
    check(value == 26'h2000000, $sformatf("queue 0 deficit %0d, expected the floor", $signed(value)));
    start = disp_log.size();
    s0 = disp_count[0];
    cand_q_drain[0] = 1'b0;
    hold_jobs = 1'b0;
    for (int i = 0; i < 200000 && disp_count[0] == s0; i++) @(negedge clk);
    others = 0;
    for (int i = start; i < disp_log.size() && disp_log[i] != 0; i++) others++;
    // -2^25 plus four quanta of 2^23 is zero, so the fifth visit dispatches
    $display("saturation: queue 0 resumed after %0d other dispatches", others);
    check(others >= 4 * (QN - 1) && others <= 5 * (QN - 1) + 1,
          $sformatf("queue 0 resumed after %0d other dispatches", others));
  endtask

  // a charge at every phase of the visit round, against a blocked queue whose
  // deficit is otherwise constant
  task automatic test_charge_phase();
    int s0;
    int amount;
    logic [RSY_DEFICIT_W-1:0] start_value;
    logic [RSY_DEFICIT_W-1:0] value;
    $display("test: charge against every visit phase");
    post_many(0, 3, B);
    set_queue(0, 4 * B, 10);
    hold_jobs = 1'b1;
    cand_q_enable[0] = 1'b1;
    wait_dispatches(1, 4000);
    s0 = (job_live[0] && job_queue[0] == 0) ? 0 : 1;
    cand_q_drain[0] = 1'b1;
    wait_held(0, 400);
    wait_cycles(2 * QN);
    for (int phase = 0; phase < 2 * QN; phase++) begin
      for (int i = 0; i < 4 * QN && dut.u_drr.visit_ptr_q != 0; i++) @(negedge clk);
      check(dut.u_drr.visit_ptr_q == 0, "visits running");
      wait_cycles(phase);
      start_value = dut.q_deficit[RSY_DEFICIT_W-1:0];
      amount = 3 + phase;
      extra_charge_slot = s0[0];
      extra_charge_cycles = amount[RSY_CHARGE_W-1:0];
      extra_charge_valid = 1'b1;
      wait_cycles(4 * QN);
      value = dut.q_deficit[RSY_DEFICIT_W-1:0];
      check(value == start_value - amount[RSY_DEFICIT_W-1:0],
            $sformatf("phase %0d: deficit %0d after a charge of %0d from %0d", phase, $signed(value),
                      amount, $signed(start_value)));
    end

    // both slots charge the queue in consecutive cycles
    cand_q_drain[0] = 1'b0;
    wait_dispatches(1, 4000);
    check(job_live == 2'b11 && job_queue[0] == 0 && job_queue[1] == 0, "both slots hold queue 0");
    for (int phase = 0; phase < 2; phase++) begin
      wait_cycles(phase);
      start_value = dut.q_deficit[RSY_DEFICIT_W-1:0];
      extra_charge_slot = 1'b0;
      extra_charge_cycles = 24'd7;
      extra_charge_valid = 1'b1;
      wait_cycles(1);
      extra_charge_slot = 1'b1;
      extra_charge_cycles = 24'd11;
      extra_charge_valid = 1'b1;
      wait_cycles(4 * QN);
      value = dut.q_deficit[RSY_DEFICIT_W-1:0];
      check(value == start_value - 26'd18,
            $sformatf("pair %0d: deficit %0d after charges of 7 and 11 from %0d", phase, $signed(value),
                      $signed(start_value)));
    end
    hold_jobs = 1'b0;
    wait_dispatches(1, 4000);
  endtask

  // Two jobs of one slot end in quick succession while the visits stream. Slot 0 holds job A
  // of queue T and slot 1 job B of queue U, both queues draining with their next descriptor
  // held, so that only charges move their deficits. Queue R waits with job C, which the visits
  // reach last. A's charge, B's charge and A's release are swept against each other, and C is
  // charged (and in odd trials failed) one to four cycles after its dispatch into slot 0.
  // Every deficit is then compared with the specification's arithmetic.
  function automatic logic [RSY_DEFICIT_W-1:0] deficit_of(int q);
    return dut.q_deficit[q*RSY_DEFICIT_W+:RSY_DEFICIT_W];
  endfunction

  function automatic longint after_charge(longint deficit, longint amount);
    longint floor_value;
    floor_value = -(longint'(1) << (RSY_DEFICIT_W - 1));
    return (deficit - amount < floor_value) ? floor_value : deficit - amount;
  endfunction

  // requests are set after the rising edge, so the slot model takes them at the next falling one
  task automatic charge_now(int s, int amount);
    extra_charge_slot = s[0];
    extra_charge_cycles = amount[RSY_CHARGE_W-1:0];
    extra_charge_valid = 1'b1;
  endtask

  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  int turnover_waiting = 0;
  int turnover_streaming = 0;

  task automatic turnover_trial(int a_release, int b_offset, int c_delay, int trial);
    int u;
    int t;
    int r;
    int nbins;
    int quantum;
    int charge_a;
    int charge_b;
    int charge_c;
    int dispatched;
    int step;
    bit b_sent;
    bit streamed;
    longint start_t;
    longint start_u;
    longint start_r;
    longint expect_r;
    string what;

    reset_all();
    manual_jobs = 1'b1;
    u = 0;
    t = 1;
    r = QN - 1;
    nbins = 2 * B;
    quantum = 4 * B;
    // the floor is reached in every eighth trial
    charge_a = (trial % 8 == 7) ? 24'hffffff : 100 + trial;
    charge_b = 300 + trial;
    charge_c = (trial % 8 == 3) ? 24'hffffff : 500 + trial;
    what = $sformatf("turnover A release %0d, B charge %0d, C charge %0d", a_release, b_offset,
                     c_delay);
    for (int q = 0; q < QN; q++) set_queue(q, quantum, 10);
    for (int q = 0; q < QN; q++) cand_q_enable[q] = (q != r);

    // A into slot 0, then B into slot 1, each queue draining behind its next descriptor
    post(t, make_desc(t, nbins));
    post(t, make_desc(t, nbins));
    wait_dispatches(1, 400);
    check(job_live[0] && job_queue[0] == t, {what, ": job A not in slot 0"});
    cand_q_drain[t] = 1'b1;
    post(u, make_desc(u, nbins));
    post(u, make_desc(u, nbins));
    wait_dispatches(1, 400);
    check(job_live[1] && job_queue[1] == u, {what, ": job B not in slot 1"});
    cand_q_drain[u] = 1'b1;
    post(r, make_desc(r, nbins));
    post(r, make_desc(r, nbins));
    cand_q_enable[r] = 1'b1;
    wait_held(t, 400);
    wait_held(u, 400);
    wait_held(r, 400);
    wait_cycles(2 * QN);
    check(dut.u_drr.visit_ptr_q == QW'(t) && !dut.u_drr.visit_open,
          {what, ": visits not parked at queue T"});
    start_t = $signed(deficit_of(t));
    start_u = $signed(deficit_of(u));
    start_r = $signed(deficit_of(r));

    // A's charge at step 3, B's at 3 + b_offset (a cycle later when it meets A's), A's
    // release at 3 + a_release. The release starts the visits, which reach R last.
    next_cycle();
    dispatched = disp_log.size();
    b_sent = 1'b0;
    streamed = 1'b0;
    step = 0;
    while (disp_log.size() == dispatched && step < 8 * QN) begin
      if (step == 3) charge_now(0, charge_a);
      else if (step >= 3 + b_offset && !b_sent) begin
        charge_now(1, charge_b);
        b_sent = 1'b1;
      end
      if (step == 3 + a_release) done_request[0] = 1'b1;
      next_cycle();
      if (dut.u_drr.visit_open && (dut.u_drr.apply_valid_q || dut.u_drr.pend_valid_q != '0))
        streamed = 1'b1;
      step++;
    end
    check(b_sent, {what, ": B was not charged before C's dispatch"});
    check(disp_log.size() == dispatched + 1 && disp_log[disp_log.size()-1] == r,
          {what, ": job C of queue R was not dispatched"});
    check(job_live[0] && job_queue[0] == r, {what, ": job C not in slot 0"});

    // C is charged, and in odd trials failed, one to four cycles after its dispatch
    cand_q_drain[r] = 1'b1;
    if (trial % 2 == 1) fail_request[0] = 1'b1;
    repeat (c_delay) next_cycle();
    charge_now(0, charge_c);
    @(negedge clk);
    #1;
    if ($signed(deficit_of(t)) == start_t) turnover_waiting++;
    if (streamed) turnover_streaming++;
    next_cycle();
    done_request[0] = 1'b1;
    wait_cycles(4 * QN);

    // T and U pay their charges alone, R its quantum and bins at the dispatch, then C's charge
    expect_r = start_r + quantum;
    if (expect_r > quantum + (longint'(1) << 23)) expect_r = quantum + (longint'(1) << 23);
    expect_r = after_charge(expect_r - nbins, charge_c);
    check($signed(deficit_of(t)) == after_charge(start_t, charge_a),
          $sformatf("%0s: queue %0d deficit %0d, expected %0d after A's charge of %0d", what, t,
                    $signed(deficit_of(t)), after_charge(start_t, charge_a), charge_a));
    check($signed(deficit_of(u)) == after_charge(start_u, charge_b),
          $sformatf("%0s: queue %0d deficit %0d, expected %0d after B's charge of %0d", what, u,
                    $signed(deficit_of(u)), after_charge(start_u, charge_b), charge_b));
    check($signed(deficit_of(r)) == expect_r,
          $sformatf("%0s: queue %0d deficit %0d, expected %0d after C's dispatch and charge of %0d",
                    what, r, $signed(deficit_of(r)), expect_r, charge_c));

    done_request[1] = 1'b1;
    wait_cycles(4);
    manual_jobs = 1'b0;
  endtask

  task automatic test_turnover();
    int trial;
    $display("test: two jobs of one slot end in quick succession while the visits stream");
    trial = 0;
    turnover_waiting = 0;
    turnover_streaming = 0;
    for (int a_release = 0; a_release <= 4; a_release++) begin
      for (int b_offset = -3; b_offset <= 3; b_offset++) begin
        for (int c_delay = 0; c_delay <= 3; c_delay++) begin
          turnover_trial(a_release, b_offset, c_delay, trial);
          trial++;
        end
      end
    end
    $display("turnover: %0d trials, %0d with a charge waiting while the visits ran, %0d with A's charge not yet in the deficit when C's charge came",
             trial, turnover_streaming, turnover_waiting);
    check(turnover_streaming > 0, "no trial had a charge waiting while the visits ran");
  endtask

  // Charges for one queue arrive back to back, so that each finds an earlier one still
  // waiting. The lookup unit cannot send these, so they are driven here directly. Every
  // deficit must equal the specification's arithmetic, each charge subtracted in turn with
  // the floor at -2^25.
  task automatic charge_burst(int slots[$], int amounts[$], int gaps[$]);
    for (int i = 0; i < slots.size(); i++) begin
      charge_now(slots[i], amounts[i]);
      next_cycle();
      repeat (gaps[i]) next_cycle();
    end
  endtask

  task automatic test_stacked();
    int s0;
    int s1;
    int slots[$];
    int amounts[$];
    int gaps[$];
    longint expect_0;
    longint expect_1;
    string what;
    $display("test: charges for one queue while an earlier one waits");

    // queue 0 holds a job in one slot and is blocked, while the visits stream on the other
    post_many(0, 3, B);
    set_queue(0, 4 * B, 10);
    hold_jobs = 1'b1;
    cand_q_enable[0] = 1'b1;
    wait_dispatches(1, 4000);
    s0 = (job_live[0] && job_queue[0] == 0) ? 0 : 1;
    cand_q_drain[0] = 1'b1;
    wait_held(0, 400);
    wait_cycles(2 * QN);

    // bursts of three to five charges at every phase of the visit round, some with a gap
    for (int length = 3; length <= 5; length++) begin
      for (int phase = 0; phase < 2 * QN; phase++) begin
        for (int i = 0; i < 4 * QN && dut.u_drr.visit_ptr_q != 0; i++) @(negedge clk);
        check(dut.u_drr.visit_ptr_q == 0, "visits running");
        wait_cycles(phase);
        @(posedge clk);
        #1;
        expect_0 = $signed(deficit_of(0));
        slots.delete();
        amounts.delete();
        gaps.delete();
        for (int k = 0; k < length; k++) begin
          slots.push_back(s0);
          amounts.push_back(11 * (k + 1) + 3 * phase + length);
          gaps.push_back((phase % 3 == 2 && k == 0) ? 1 : 0);
          expect_0 = after_charge(expect_0, amounts[k]);
        end
        charge_burst(slots, amounts, gaps);
        wait_cycles(8 * QN);
        what = $sformatf("burst of %0d at phase %0d", length, phase);
        check($signed(deficit_of(0)) == expect_0,
              $sformatf("%0s: queue 0 deficit %0d, expected %0d", what, $signed(deficit_of(0)), expect_0));
      end
    end

    // queue 1 takes the other slot, and both slots charge both queues interleaved
    post_many(1, 2, B);
    set_queue(1, 4 * B, 10);
    cand_q_enable[1] = 1'b1;
    wait_dispatches(1, 4000);
    s1 = 1 - s0;
    check(job_live[s1] && job_queue[s1] == 1, "queue 1 holds the other slot");
    cand_q_drain[1] = 1'b1;
    wait_held(1, 400);
    wait_cycles(2 * QN);
    @(posedge clk);
    #1;
    expect_0 = $signed(deficit_of(0));
    expect_1 = $signed(deficit_of(1));
    slots = '{s0, s1, s0, s0, s1, s1, s0, s1};
    amounts = '{101, 202, 303, 404, 505, 606, 707, 808};
    gaps = '{0, 0, 0, 0, 0, 0, 0, 0};
    for (int k = 0; k < slots.size(); k++) begin
      if (slots[k] == s0) expect_0 = after_charge(expect_0, amounts[k]);
      else expect_1 = after_charge(expect_1, amounts[k]);
    end
    charge_burst(slots, amounts, gaps);
    wait_cycles(8 * QN);
    check($signed(deficit_of(0)) == expect_0,
          $sformatf("interleaved: queue 0 deficit %0d, expected %0d", $signed(deficit_of(0)), expect_0));
    check($signed(deficit_of(1)) == expect_1,
          $sformatf("interleaved: queue 1 deficit %0d, expected %0d", $signed(deficit_of(1)), expect_1));
    // five full charges: the waiting sum passes the deficit's range and the floor is reached
    @(posedge clk);
    #1;
    expect_0 = $signed(deficit_of(0));
    slots.delete();
    amounts.delete();
    gaps.delete();
    for (int k = 0; k < 5; k++) begin
      slots.push_back(s0);
      amounts.push_back(24'hffffff);
      gaps.push_back(0);
      expect_0 = after_charge(expect_0, 24'hffffff);
    end
    charge_burst(slots, amounts, gaps);
    wait_cycles(8 * QN);
    check($signed(deficit_of(0)) == expect_0 && expect_0 == -(longint'(1) << (RSY_DEFICIT_W - 1)),
          $sformatf("full burst: queue 0 deficit %0d, expected the floor %0d", $signed(deficit_of(0)),
                    expect_0));

    hold_jobs = 1'b0;
    cand_q_drain[0] = 1'b0;
    cand_q_drain[1] = 1'b0;
    wait_dispatches(1, 4000);
  endtask

  task automatic test_abort_outstanding();
    int q;
    desc_t d;
    $display("test: abort with a descriptor read outstanding");
    q = 2;
    post_many(q, 2, 2 * B);
    hold_return[q] = 1'b1;
    cand_q_enable[q] = 1'b1;
    for (int i = 0; i < 200 && outstanding[q] == 0; i++) @(negedge clk);
    check(outstanding[q] == 1, "read issued");
    abort(q, 1'b0);
    // the descriptor is rewritten before the stale read returns
    d = make_desc(q, 3 * B);
    ring[q][0] = d;
    store_desc(q, 0, d);
    wait_cycles(20);
    check(abort_done_count[q] == 0, "abort done with the read outstanding");
    hold_return[q] = 1'b0;
    for (int i = 0; i < 200 && abort_done_count[q] == 0; i++) @(negedge clk);
    check(abort_done_count[q] == 1, "abort done after the stale read");
    check(!dut.q_held[q], "stale descriptor held");
    cand_q_enable[q] = 1'b1;
    wait_dispatches(2, 4000);
    check(disp_count[q] == 2, "fetching resumes at the oldest undispatched descriptor");
  endtask

  task automatic test_abort_held();
    int q;
    $display("test: abort with the descriptor held");
    q = 3 % QN;
    post_many(q, 2, 2 * B);
    cand_q_drain[q] = 1'b1;
    cand_q_enable[q] = 1'b1;
    wait_held(q, 200);
    abort(q, 1'b0);
    wait_cycles(2);
    check(abort_done_count[q] == 1, "abort done at once");
    check(!dut.q_held[q], "held copy discarded");
    cand_q_drain[q] = 1'b0;
    cand_q_enable[q] = 1'b1;
    wait_dispatches(2, 4000);
    check(disp_count[q] == 2, "both descriptors dispatched after the abort");
  endtask

  task automatic test_abort_dispatch(int offset);
    int q;
    int disp_before;
    $display("test: abort %0d cycles before the dispatch cycle", offset);
    q = 0;
    post_many(q, 2, 2 * B);
    cand_q_enable[q] = 1'b1;
    // time the abort from the decision stage
    for (int i = 0; i < 400 && !dut.u_drr.v2_take; i++) @(negedge clk);
    check(dut.u_drr.v2_take, "decision seen");
    disp_before = disp_log.size();
    if (offset == 0) @(negedge clk);
    cand_q_abort[q] = 1'b1;
    cand_q_enable[q] = 1'b0;
    #1;
    check(!sched_disp_valid, "dispatch in the abort cycle");
    check(!sched_slot_valid[disp_slot_expected], "slot valid in the abort cycle");
    @(negedge clk);
    cand_q_abort[q] = 1'b0;
    wait_cycles(4);
    check(disp_log.size() == disp_before, "aborted dispatch happened");
    check(abort_done_count[q] == 1, "abort done");
    expected_fetch[q] = disp_count[q];
    cand_q_enable[q] = 1'b1;
    wait_dispatches(2, 4000);
    check(disp_count[q] == 2, "queue resumes after the abort");
  endtask

  task automatic test_abort_in_slot();
    int q;
    int p;
    int s;
    $display("test: abort with a job in a slot");
    q = 1;
    p = 2;
    job_base = 400;
    post_many(q, 4, 4 * B);
    post_many(p, 4, 4 * B);
    cand_q_enable[q] = 1'b1;
    cand_q_enable[p] = 1'b1;
    wait_dispatches(2, 4000);
    s = -1;
    for (int i = 0; i < JS; i++) if (job_live[i] && job_queue[i] == q) s = i;
    check(s >= 0, "a job of the queue is in a slot");
    abort(q, 1'b0);
    check(sched_slot_abort[s] && sched_slot_kill[s], "abort flag on the slot");
    check(!sched_slot_abort[1-s], "other slot untouched");
    wait_cycles(5);
    check(sched_slot_abort[s] && sched_slot_valid[s], "abort sticky while the job drains");
    check(abort_done_count[q] == 0, "abort done while the job is in a slot");
    for (int i = 0; i < 4000 && abort_done_count[q] == 0; i++) @(negedge clk);
    check(abort_done_count[q] == 1, "abort done after the slot is freed");
    check(in_slot[q] == 0, "slot freed before abort done");
    wait_dispatches(1, 4000);
    check(disp_log[disp_log.size()-1] == p, "the other queue carries on");
    // read error on the other queue's job
    for (int i = 0; i < 4000 && !(job_live[0] || job_live[1]); i++) @(negedge clk);
    for (int i = 0; i < JS; i++) begin
      if (job_live[i]) begin
        fail_request[i] = 1'b1;
        @(negedge clk);
        @(negedge clk);
        check(sched_slot_fail[i] && sched_slot_kill[i] && !sched_slot_abort[i], "fail flag set");
        break;
      end
    end
    cand_q_enable[q] = 1'b1;
    wait_dispatches(4, 8000);
    job_base = 40;
  endtask

  task automatic test_drain();
    int q;
    int count;
    $display("test: drain");
    q = 0;
    job_base = 300;
    post_many(q, 6, 4 * B);
    cand_q_enable[q] = 1'b1;
    wait_dispatches(1, 4000);
    cand_q_drain[q] = 1'b1;
    count = disp_count[q];
    wait_cycles(2);
    check(!sched_q_drained[q], "drained with a job in a slot");
    for (int i = 0; i < 4000 && !sched_q_drained[q]; i++) @(negedge clk);
    check(sched_q_drained[q], "drained after the jobs completed");
    wait_cycles(50);
    check(disp_count[q] <= count + 1, "dispatch while draining");
    cand_q_drain[q] = 1'b0;
    wait_dispatches(1, 4000);
    job_base = 40;
  endtask

  task automatic test_desc_error();
    int q;
    $display("test: descriptor read error and ring reset");
    q = 2;
    post_many(q, 3, 2 * B);
    err_beat[slot_addr(q, 1)] = BEATS - 1;
    cand_q_enable[q] = 1'b1;
    wait_dispatches(1, 4000);
    for (int i = 0; i < 400 && desc_error_count[q] == 0; i++) @(negedge clk);
    check(desc_error_count[q] == 1, "descriptor error reported");
    wait_cycles(200);
    check(disp_count[q] == 1, "halted queue dispatched");
    check(outstanding[q] == 0 && !sched_q_busy[q], "halted queue fetched");
    cand_q_enable[q] = 1'b0;
    for (int i = 0; i < 4000 && in_slot[q] != 0; i++) @(negedge clk);
    err_beat.delete();
    ring_reset(q);
    expected_fetch[q] = 0;
    post_many(q, 2, 2 * B);
    cand_q_enable[q] = 1'b1;
    wait_dispatches(2, 4000);
    check(disp_count[q] == 2, "ring reset restarts the queue at slot 0");
    if (BEATS > 1) begin
      $display("test: error on the first beat");
      cand_q_enable[q] = 1'b0;
      wait_cycles(200);
      ring_reset(q);
      expected_fetch[q] = 0;
      post_many(q, 2, 2 * B);
      err_beat[slot_addr(q, 0)] = 0;
      cand_q_enable[q] = 1'b1;
      for (int i = 0; i < 400 && desc_error_count[q] < 2; i++) @(negedge clk);
      check(desc_error_count[q] == 2, "first-beat error reported");
      check(disp_count[q] == 0, "errored descriptor dispatched");
    end
  endtask

  task automatic test_ring_reset_held();
    int q;
    $display("test: ring reset discards the held descriptor");
    q = 1;
    post_many(q, 3, 2 * B);
    cand_q_drain[q] = 1'b1;
    cand_q_enable[q] = 1'b1;
    wait_held(q, 200);
    cand_q_enable[q] = 1'b0;
    wait_cycles(2);
    ring_reset(q);
    check(!dut.q_held[q], "held copy kept over a ring reset");
    expected_fetch[q] = 0;
    post_many(q, 2, 3 * B);
    cand_q_drain[q] = 1'b0;
    cand_q_enable[q] = 1'b1;
    wait_dispatches(2, 4000);
    check(disp_count[q] == 2, "dispatches after ring reset");
  endtask

  string only;

  initial begin
    if (!$value$plusargs("TEST=%s", only)) only = "all";
    $display("rsy_sched_tb: %0d queues, %0d-bit beats, test %s", QN, DBW, only);

    if (only == "all" || only == "fetch") begin reset_all(); test_fetch_validation(); end
    if (only == "all" || only == "weights") begin reset_all(); test_fair_weights(); end
    if (only == "all" || only == "sizes") begin reset_all(); test_fair_sizes(); end
    if (only == "all" || only == "blocked") begin reset_all(); test_blocked_release(); end
    if (only == "all" || only == "charges") begin reset_all(); test_charges(); end
    if (only == "all" || only == "saturation") begin reset_all(); test_saturation(); end
    if (only == "all" || only == "phase") begin reset_all(); test_charge_phase(); end
    if (only == "all" || only == "turnover") test_turnover();
    if (only == "all" || only == "stacked") begin reset_all(); test_stacked(); end
    if (only == "all" || only == "abort") begin
      reset_all(); test_abort_outstanding();
      reset_all(); test_abort_held();
      reset_all(); test_abort_dispatch(0);
      reset_all(); test_abort_dispatch(1);
      reset_all(); test_abort_in_slot();
    end
    if (only == "all" || only == "drain") begin reset_all(); test_drain(); end
    if (only == "all" || only == "errors") begin
      reset_all(); test_desc_error();
      reset_all(); test_ring_reset_held();
    end

    $display("rsy_sched_tb: %0d checks, %0d errors, %0d dispatches in the last test", checks, errors,
             disp_log.size());
    if (errors == 0 && checks > 0) $display("TEST %s PASS", only);
    else $error("TEST %s FAIL", only);
    $finish;
  end

  // cycle watchdog
  initial begin
    #200000000;
    $error("TEST %s FAIL: cycle watchdog", only);
    $finish;
  end

endmodule

module tb_cand;
  `include "rsy_params.vh"

  localparam QN = RSY_QUEUES;
  localparam JS = RSY_JOB_SLOTS;
  localparam LV = RSY_LEVELS;
  localparam SUM_W = RSY_SUM_W;
  localparam RPB = RSY_REC_PER_BEAT;
  localparam DW = RSY_AXI_DW;
  localparam SW = RSY_AXI_SW;
  localparam BEAT_BYTES = RSY_AXI_SW;
  localparam CREDITS = RSY_CFIFO_DEPTH;
  localparam longint DESC_REGION = 64'h80_0000_0000;
  localparam int WATCHDOG_CYCLES = 400000;

  // queue register offsets as byte addresses
  function automatic logic [15:0] qreg(int queue, logic [6:0] offset);
    return RSY_REG_QBASE + RSY_REG_QSTRIDE * queue + offset;
  endfunction

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [15:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire axi_awvalid;
  logic axi_awready;
  wire [RSY_AXI_IDW-1:0] axi_awid;
  wire [RSY_AXI_AW-1:0] axi_awaddr;
  wire [7:0] axi_awlen;
  wire [2:0] axi_awsize;
  wire [1:0] axi_awburst;
  wire axi_wvalid;
  logic axi_wready;
  wire [DW-1:0] axi_wdata;
  wire [SW-1:0] axi_wstrb;
  wire axi_wlast;
  logic axi_bvalid;
  wire axi_bready;
  logic [RSY_AXI_IDW-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic peak_valid;
  logic peak_slot;
  logic [RSY_BIN_W-1:0] peak_bin;
  logic peak_last;
  logic peak_nodata;
  logic [LV-1:0] peak_hit;
  logic [LV*SUM_W-1:0] peak_sum;
  logic sched_disp_valid;
  logic sched_disp_slot;
  logic [RSY_QW-1:0] sched_disp_queue;
  logic [RSY_QUOTA_W-1:0] sched_disp_quota;
  logic [JS-1:0] sched_slot_valid;
  logic [JS*RSY_QW-1:0] sched_slot_queue;
  logic [JS*RSY_QUOTA_W-1:0] sched_slot_quota;
  logic [JS*RSY_BEAM_W-1:0] sched_slot_beam;
  logic [JS*RSY_DM_W-1:0] sched_slot_dm;
  logic [JS*RSY_JTAG_W-1:0] sched_slot_tag;
  logic [JS*RSY_AXI_AW-1:0] sched_slot_desc_addr;
  logic [JS-1:0] sched_slot_invalid;
  logic [JS-1:0] sched_slot_abort;
  logic [JS-1:0] sched_slot_fail;
  wire [JS-1:0] sched_slot_kill;
  wire [1:0] cand_credit_return;
  wire [JS-1:0] cand_job_done;
  logic lkp_charge_valid;
  logic lkp_charge_slot;
  logic [RSY_CHARGE_W-1:0] lkp_charge_cycles;
  wire [QN-1:0] cand_q_enable;
  wire [QN-1:0] cand_q_drain;
  wire [QN-1:0] cand_q_abort;
  wire [QN-1:0] cand_q_ring_reset;
  wire [QN*RSY_AXI_AW-1:0] cand_q_desc_base;
  wire [QN*RSY_DSIZE_W-1:0] cand_q_desc_size;
  wire [QN*RSY_DPTR_W-1:0] cand_q_desc_tail;
  wire [QN*RSY_QUANTUM_W-1:0] cand_q_quantum;
  wire [QN*RSY_QUOTA_W-1:0] cand_q_quota;
  wire [QN-1:0] cand_q_quota_fits;
  wire [QN-1:0] cand_q_reserve_ok;
  wire [QN-1:0] cand_q_halt;
  logic [QN-1:0] sched_q_idle;
  logic [QN-1:0] sched_q_busy;
  logic [QN-1:0] sched_q_drained;
  logic [QN-1:0] sched_q_abort_done;
  logic [QN-1:0] sched_q_desc_error;
  logic pref_count_burst;
  logic rtn_count_beat;
  logic lkp_count_busy;
  logic lkp_count_stall_lane;
  logic lkp_count_stall_credit;
  wire [QN-1:0] irq;

  assign sched_slot_kill = sched_slot_abort | sched_slot_fail;

  rsy_cand u_dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .apb_psel              (apb_psel),
    .apb_penable           (apb_penable),
    .apb_pwrite            (apb_pwrite),
    .apb_paddr             (apb_paddr),
    .apb_pwdata            (apb_pwdata),
    .apb_pstrb             (apb_pstrb),
    .apb_pprot             (apb_pprot),
    .apb_prdata            (apb_prdata),
    .apb_pready            (apb_pready),
    .apb_pslverr           (apb_pslverr),
    .axi_awvalid           (axi_awvalid),
    .axi_awready           (axi_awready),
    .axi_awid              (axi_awid),
    .axi_awaddr            (axi_awaddr),
    .axi_awlen             (axi_awlen),
    .axi_awsize            (axi_awsize),
    .axi_awburst           (axi_awburst),
    .axi_wvalid            (axi_wvalid),
    .axi_wready            (axi_wready),
    .axi_wdata             (axi_wdata),
    .axi_wstrb             (axi_wstrb),
    .axi_wlast             (axi_wlast),
    .axi_bvalid            (axi_bvalid),
    .axi_bready            (axi_bready),
    .axi_bid               (axi_bid),
    .axi_bresp             (axi_bresp),
    .peak_valid            (peak_valid),
    .peak_slot             (peak_slot),
    .peak_bin              (peak_bin),
    .peak_last             (peak_last),
    .peak_nodata           (peak_nodata),
    .peak_hit              (peak_hit),
    .peak_sum              (peak_sum),
    .sched_disp_valid      (sched_disp_valid),
    .sched_disp_slot       (sched_disp_slot),
    .sched_disp_queue      (sched_disp_queue),
    .sched_disp_quota      (sched_disp_quota),
    .sched_slot_valid      (sched_slot_valid),
    .sched_slot_queue      (sched_slot_queue),
    .sched_slot_quota      (sched_slot_quota),
    .sched_slot_beam       (sched_slot_beam),
    .sched_slot_dm         (sched_slot_dm),
    .sched_slot_tag        (sched_slot_tag),
    .sched_slot_desc_addr  (sched_slot_desc_addr),
    .sched_slot_invalid    (sched_slot_invalid),
    .sched_slot_abort      (sched_slot_abort),
    .sched_slot_fail       (sched_slot_fail),
    .sched_slot_kill       (sched_slot_kill),
    .cand_credit_return    (cand_credit_return),
    .cand_job_done         (cand_job_done),
    .lkp_charge_valid      (lkp_charge_valid),
    .lkp_charge_slot       (lkp_charge_slot),
    .lkp_charge_cycles     (lkp_charge_cycles),
    .cand_q_enable         (cand_q_enable),
    .cand_q_drain          (cand_q_drain),
    .cand_q_abort          (cand_q_abort),
    .cand_q_ring_reset     (cand_q_ring_reset),
    .cand_q_desc_base      (cand_q_desc_base),
    .cand_q_desc_size      (cand_q_desc_size),
    .cand_q_desc_tail      (cand_q_desc_tail),
    .cand_q_quantum        (cand_q_quantum),
    .cand_q_quota          (cand_q_quota),
    .cand_q_quota_fits     (cand_q_quota_fits),
    .cand_q_reserve_ok     (cand_q_reserve_ok),
    .cand_q_halt           (cand_q_halt),
    .sched_q_idle          (sched_q_idle),
    .sched_q_busy          (sched_q_busy),
    .sched_q_drained       (sched_q_drained),
    .sched_q_abort_done    (sched_q_abort_done),
    .sched_q_desc_error    (sched_q_desc_error),
    .pref_count_burst      (pref_count_burst),
    .rtn_count_beat        (rtn_count_beat),
    .lkp_count_busy        (lkp_count_busy),
    .lkp_count_stall_lane  (lkp_count_stall_lane),
    .lkp_count_stall_credit(lkp_count_stall_credit),
    .irq                   (irq)
  );

  // bookkeeping
  int errors;
  int cycle;
  string test_name;
  int seed;

  task automatic fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    errors = 0;
  end

  // apb master
  semaphore apb_lock;
  initial apb_lock = new(1);

  // an access cut short by a reset is dropped without checks
  bit apb_cut;
  logic expect_cut_error;

  task automatic apb_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic slverr);
    int waits;
    apb_lock.get(1);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    apb_pstrb = $urandom;
    apb_pprot = $urandom;
    @(negedge clk);
    apb_penable = 1'b1;
    waits = 0;
    apb_cut = 1'b0;
    while (1) begin
      @(posedge clk);
      if (!rst_n) begin
        apb_cut = 1'b1;
        break;
      end
      if (apb_pready) break;
      waits++;
      if (waits > 4) begin
        fail($sformatf("apb access to %h never completed", addr));
        break;
      end
    end
    if (!apb_cut && waits != 1) fail($sformatf("apb access to %h took %0d wait states", addr, waits));
    rdata = apb_cut ? 32'd0 : apb_prdata;
    slverr = apb_cut ? expect_cut_error : apb_pslverr;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_lock.put(1);
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] data, logic expect_error = 1'b0);
    logic [31:0] rdata;
    logic slverr;
    expect_cut_error = expect_error;
    apb_access(1'b1, addr, data, rdata, slverr);
    if (slverr !== expect_error) fail($sformatf("write %h to %h: pslverr %b, expected %b", data, addr, slverr, expect_error));
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data, input logic expect_error = 1'b0);
    logic slverr;
    apb_access(1'b0, addr, 32'd0, data, slverr);
    if (slverr !== expect_error) fail($sformatf("read of %h: pslverr %b, expected %b", addr, slverr, expect_error));
    if (slverr && data !== 32'd0) fail($sformatf("read of %h with pslverr returned %h", addr, data));
  endtask

  task automatic reg_expect(logic [15:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expected) fail($sformatf("%s at %h reads %h, expected %h", what, addr, data, expected));
  endtask

  // memory behind the write port
  byte unsigned memory[longint];

  function automatic logic [31:0] mem_word(longint addr);
    logic [31:0] word;
    for (int b = 0; b < 4; b++) begin
      word[b*8+:8] = memory.exists(addr + b) ? memory[addr+b] : 8'hxx;
    end
    return word;
  endfunction

  // jobs
  typedef struct {
    logic [RSY_BIN_W-1:0] bin;
    logic last;
    logic nodata;
    logic [LV-1:0] hit;
    logic [LV*SUM_W-1:0] sum;
  } item_t;

  typedef struct {
    logic [RSY_BIN_W-1:0] bin;
    logic [SUM_W-1:0] sum;
    int level;
  } record_t;

  class job_c;
    int id;
    int queue;
    int slot;
    int nbins;
    bit invalid;
    int quota;
    logic [31:0] tag;
    logic [15:0] beam;
    logic [15:0] dm;
    longint desc_addr;
    item_t items[$];
    int kill_at;
    bit kill_is_abort;
    int extra_after_kill;
    logic [RSY_CHARGE_W-1:0] charge;
    bit cmpl_error;
    record_t records[$];
    longint first;
    int drop_spectrum;
    int drop_interval;
    int bin_count;
    bit write_error;
    bit done;
  endclass

  // configuration per queue
  int cand_size[QN];
  longint cand_base[QN];
  int quota_spectrum[QN];
  int quota_interval[QN];
  bit interval_on;
  int desc_size[QN];
  longint desc_base[QN];
  int cand_error_percent[QN];

  // model state per queue
  longint model_index[QN];
  longint model_tail[QN];
  longint model_head[QN];
  int interval_count[QN];
  int jobs_done[QN];
  int desc_slot[QN];
  int exp_records[QN];
  int exp_drop_spectrum[QN];
  int exp_drop_interval[QN];
  longint exp_bins[QN];
  int exp_read_errors[QN];
  bit exp_halt[QN];
  longint reserved[QN];

  job_c slot_job[JS];
  job_c issue_list[$];
  job_c all_jobs[$];
  int next_job_id;
  int next_slot;
  bit exact_interval;

  // items of a job and the records that the quota filter keeps
  function automatic job_c make_job(int queue, int nbins, int density, bit invalid, int kill_at,
                                    bit kill_is_abort, bit cmpl_error);
    job_c job = new();
    int spectrum_accepted;
    job.id = next_job_id++;
    job.queue = queue;
    job.nbins = invalid ? 0 : nbins;
    job.invalid = invalid;
    job.quota = invalid ? 0 : quota_spectrum[queue];
    job.tag = $urandom;
    job.beam = $urandom;
    job.dm = $urandom;
    job.desc_addr = desc_base[queue] + 64 * (desc_slot[queue] % (1 << desc_size[queue]));
    desc_slot[queue]++;
    job.kill_at = kill_at;
    job.kill_is_abort = kill_is_abort;
    job.extra_after_kill = (kill_at >= 0) ? 3 : 0;
    job.charge = $urandom;
    job.cmpl_error = cmpl_error;
    job.first = model_index[queue];
    for (int bin = 0; bin < job.nbins; bin++) begin
      item_t item;
      if (kill_at >= 0 && bin >= kill_at + job.extra_after_kill) break;
      item.bin = bin;
      item.last = (bin == job.nbins - 1) && (kill_at < 0);
      item.nodata = 1'b0;
      for (int level = 0; level < LV; level++) begin
        item.hit[level] = ($urandom_range(99) < density);
        item.sum[level*SUM_W+:SUM_W] = {$urandom, $urandom};
      end
      job.items.push_back(item);
    end
    if (invalid || kill_at >= 0) begin
      item_t item;
      item.bin = 0;
      item.last = 1'b1;
      item.nodata = 1'b1;
      item.hit = '1;
      item.sum = '0;
      job.items.push_back(item);
    end

    // quota filter, one candidate at a time in (bin, level) order
    spectrum_accepted = 0;
    for (int index = 0; index < job.items.size(); index++) begin
      item_t item = job.items[index];
      if (item.nodata) continue;
      job.bin_count++;
      if (kill_at >= 0 && index >= kill_at) continue;
      for (int level = 0; level < LV; level++) begin
        if (!item.hit[level]) continue;
        if (spectrum_accepted == job.quota) begin
          job.drop_spectrum++;
        end else if (interval_on && quota_interval[queue] != 0 && interval_count[queue] >= quota_interval[queue]) begin
          job.drop_interval++;
        end else begin
          record_t record;
          record.bin = item.bin;
          record.sum = item.sum[level*SUM_W+:SUM_W];
          record.level = level + 1;
          job.records.push_back(record);
          spectrum_accepted++;
          interval_count[queue]++;
        end
      end
    end
    model_index[queue] += job.records.size();
    exp_records[queue] += job.records.size();
    exp_drop_spectrum[queue] += job.drop_spectrum;
    exp_drop_interval[queue] += job.drop_interval;
    exp_bins[queue] += job.bin_count;
    if (kill_at >= 0 && !kill_is_abort) exp_read_errors[queue]++;
    return job;
  endfunction

  // scheduler model: dispatch into alternating slots
  bit slot_busy[JS];

  task automatic dispatch(job_c job);
    int slot = next_slot;
    int waited = 0;
    while (slot_busy[slot]) @(posedge clk);
    if (!job.invalid) begin
      // wait for a settled answer from the ring credit
      while (1) begin
        @(negedge clk);
        if (cand_q_reserve_ok[job.queue]) break;
        waited++;
        if (waited > WATCHDOG_CYCLES) begin
          fail("reserve_ok never rose");
          break;
        end
      end
    end else begin
      @(negedge clk);
    end
    if (!job.invalid) begin
      longint used = model_tail[job.queue] + reserved[job.queue] - model_head[job.queue];
      if (used + job.quota > (longint'(1) << cand_size[job.queue])) begin
        fail($sformatf("reserve_ok high for queue %0d with %0d records used of %0d", job.queue, used,
                       longint'(1) << cand_size[job.queue]));
      end
      if (waited > 0) stat_reserve_waits++;
    end
    if (!job.invalid && cand_q_quota[job.queue*RSY_QUOTA_W+:RSY_QUOTA_W] != job.quota) begin
      fail($sformatf("cand_q_quota of queue %0d is %0d, expected %0d", job.queue,
                     cand_q_quota[job.queue*RSY_QUOTA_W+:RSY_QUOTA_W], job.quota));
    end
    job.slot = slot;
    slot_job[slot] = job;
    slot_busy[slot] = 1'b1;
    next_slot = 1 - next_slot;
    reserved[job.queue] += job.quota;
    sched_disp_valid = 1'b1;
    sched_disp_slot = slot;
    sched_disp_queue = job.queue;
    sched_disp_quota = job.quota;
    sched_slot_valid[slot] = 1'b1;
    sched_slot_queue[slot*RSY_QW+:RSY_QW] = job.queue;
    sched_slot_quota[slot*RSY_QUOTA_W+:RSY_QUOTA_W] = quota_spectrum[job.queue];
    sched_slot_beam[slot*RSY_BEAM_W+:RSY_BEAM_W] = job.beam;
    sched_slot_dm[slot*RSY_DM_W+:RSY_DM_W] = job.dm;
    sched_slot_tag[slot*RSY_JTAG_W+:RSY_JTAG_W] = job.tag;
    sched_slot_desc_addr[slot*RSY_AXI_AW+:RSY_AXI_AW] = job.desc_addr;
    sched_slot_invalid[slot] = job.invalid;
    sched_slot_abort[slot] = 1'b0;
    sched_slot_fail[slot] = 1'b0;
    @(negedge clk);
    sched_disp_valid = 1'b0;
    issue_list.push_back(job);
    all_jobs.push_back(job);
  endtask

  // peak item driver with the issue-stage credit
  int credits;
  int gap_percent;
  int density_min;
  bit driver_idle;

  always @(posedge clk) begin
    if (rst_n) begin
      credits <= credits + cand_credit_return - (peak_valid ? 1 : 0);
    end
  end

  always @(negedge clk) begin
    if (rst_n && credits > CREDITS) fail($sformatf("credits %0d above the fifo depth", credits));
  end

  task automatic drive_items();
    forever begin
      job_c job;
      driver_idle = 1'b1;
      while (issue_list.size() == 0) @(negedge clk);
      driver_idle = 1'b0;
      job = issue_list.pop_front();
      for (int index = 0; index < job.items.size(); index++) begin
        item_t item = job.items[index];
        if (index == job.kill_at) begin
          repeat (6) @(negedge clk);
          if (job.kill_is_abort) sched_slot_abort[job.slot] = 1'b1;
          else sched_slot_fail[job.slot] = 1'b1;
        end
        while (rst_n && (credits <= 0 || $urandom_range(99) < gap_percent)) begin
          @(negedge clk);
        end
        if (!rst_n) break;
        peak_valid = 1'b1;
        peak_slot = job.slot;
        peak_bin = item.bin;
        peak_last = item.last;
        peak_nodata = item.nodata;
        peak_hit = item.hit;
        peak_sum = item.sum;
        if (item.last) begin
          lkp_charge_valid = 1'b1;
          lkp_charge_slot = job.slot;
          lkp_charge_cycles = job.charge;
        end
        @(negedge clk);
        peak_valid = 1'b0;
        peak_hit = $urandom;
        peak_sum = {$urandom, $urandom, $urandom, $urandom};
        lkp_charge_valid = 1'b0;
      end
    end
  endtask

  // axi write slave
  typedef struct {
    longint addr;
    int len;
    int id;
    int beats;
    bit completion;
    int owner;
    bit error;
  } burst_t;

  int stat_reserve_waits;
  int stat_first_beat_cycle;
  int stat_last_beat_cycle;
  int stat_bursts;
  int stat_beats;
  int stat_partial_beats;
  int stat_page_ends;
  int stat_ring_ends;
  int stat_long_bursts;
  int stat_error_responses;
  int stat_status[8];

  burst_t aw_list[$];
  burst_t b_list[$];
  int b_delay[$];
  int outstanding;
  int aw_ready_percent;
  int w_ready_percent;
  int b_max_latency;
  int error_burst_count[QN];

  function automatic job_c job_of_desc(longint addr);
    foreach (all_jobs[index]) begin
      if (!all_jobs[index].done && all_jobs[index].desc_addr == addr) return all_jobs[index];
    end
    return null;
  endfunction

  function automatic job_c job_of_record(int queue, longint ring_position);
    longint size = longint'(1) << cand_size[queue];
    foreach (all_jobs[index]) begin
      job_c job = all_jobs[index];
      if (job.queue != queue || job.done) continue;
      for (longint record = job.first; record < job.first + job.records.size(); record++) begin
        if ((record % size) == ring_position) return job;
      end
    end
    return null;
  endfunction

  always @(negedge clk) begin
    axi_awready = rst_n && ($urandom_range(99) < aw_ready_percent);
    axi_wready = rst_n && (aw_list.size() != 0) && ($urandom_range(99) < w_ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && axi_awvalid && axi_awready) begin
      burst_t burst;
      longint last_byte;
      burst.addr = axi_awaddr;
      burst.len = axi_awlen;
      burst.id = axi_awid;
      burst.beats = 0;
      burst.owner = -1;
      burst.completion = (axi_awaddr >= DESC_REGION);
      burst.error = 1'b0;
      last_byte = burst.addr + (burst.len + 1) * BEAT_BYTES - 1;
      if (axi_awsize != RSY_AXI_SIZE) fail("awsize is not the full width");
      if (axi_awburst != RSY_BURST_INCR) fail("awburst is not INCR");
      if (axi_awid >= QN) fail($sformatf("awid %0d is not a queue", axi_awid));
      if (burst.addr % BEAT_BYTES != 0) fail("awaddr not beat aligned");
      if ((burst.addr >> 12) != (last_byte >> 12)) fail($sformatf("burst at %h crosses 4 KB", burst.addr));
      if (axi_awlen > 15) fail("burst longer than 16 beats");
      outstanding++;
      if (outstanding > RSY_WR_OUTSTANDING) fail("more than 16 write bursts outstanding");
      if (burst.completion) begin
        automatic job_c job = job_of_desc(burst.addr);
        if (job == null) fail($sformatf("completion write to %h matches no job", burst.addr));
        else begin
          if (job.queue != axi_awid) fail("completion awid is not the queue");
          if (burst.len != RSY_DESC_BEATS - 1) fail("completion burst length");
          burst.owner = job.id;
          burst.error = job.cmpl_error;
        end
      end else begin
        automatic int queue = axi_awid;
        automatic longint ring_bytes = longint'(RSY_REC_BYTES) << cand_size[queue];
        if (burst.addr < cand_base[queue] || last_byte >= cand_base[queue] + ring_bytes) begin
          fail($sformatf("burst %h..%h leaves the ring of queue %0d", burst.addr, last_byte, queue));
        end
        burst.error = ($urandom_range(99) < cand_error_percent[queue]);
      end
      if (!burst.completion) begin
        stat_bursts++;
        if (((last_byte + 1) & 12'hfff) == 0) stat_page_ends++;
        if (last_byte + 1 == cand_base[axi_awid] + (longint'(RSY_REC_BYTES) << cand_size[axi_awid])) stat_ring_ends++;
        if (burst.len == 15) stat_long_bursts++;
      end
      aw_list.push_back(burst);
    end
  end

  always @(posedge clk) begin
    if (rst_n && axi_wvalid && axi_wready) begin
      if (aw_list.size() == 0) begin
        fail("w beat without a burst");
      end else begin
        automatic longint beat_addr = aw_list[0].addr + aw_list[0].beats * BEAT_BYTES;
        automatic bit last_expected = (aw_list[0].beats == aw_list[0].len);
        if (axi_wlast !== last_expected) fail($sformatf("wlast %b on beat %0d of a %0d-beat burst",
                                                        axi_wlast, aw_list[0].beats, aw_list[0].len + 1));
        if (aw_list[0].completion) begin
          if (axi_wstrb !== '1) fail("completion beat with strobes low");
        end else begin
          if (axi_wstrb == '0) fail("candidate beat without strobes");
          stat_beats++;
          if (stat_beats == 1) stat_first_beat_cycle = cycle;
          stat_last_beat_cycle = cycle;
          if (axi_wstrb != '1) stat_partial_beats++;
          for (int position = 0; position < RPB; position++) begin
            automatic logic [15:0] strobes = axi_wstrb[position*16+:16];
            if (strobes != 16'h0000 && strobes != 16'hffff) fail("strobes split a record");
            if (strobes == 16'hffff) begin
              automatic int queue = aw_list[0].id;
              automatic longint ring_position = (beat_addr + position * 16 - cand_base[queue]) / 16;
              automatic job_c owner = job_of_record(queue, ring_position);
              if (owner == null) fail($sformatf("record written at ring position %0d of queue %0d belongs to no job",
                                               ring_position, queue));
              else if (aw_list[0].owner < 0) aw_list[0].owner = owner.id;
              else if (aw_list[0].owner != owner.id) fail("a burst holds records of two jobs");
            end
          end
        end
        for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
          if (axi_wstrb[byte_index]) memory[beat_addr+byte_index] = axi_wdata[byte_index*8+:8];
        end
        aw_list[0].beats++;
        if (axi_wlast) begin
          b_list.push_back(aw_list[0]);
          b_delay.push_back(cycle + $urandom_range(b_max_latency));
          void'(aw_list.pop_front());
        end
      end
    end
  end

  task automatic respond_b();
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        axi_bvalid = 1'b0;
        continue;
      end
      if (b_list.size() != 0 && cycle >= b_delay[0]) begin
        burst_t burst = b_list.pop_front();
        void'(b_delay.pop_front());
        axi_bvalid = 1'b1;
        axi_bid = burst.id;
        axi_bresp = burst.error ? ($urandom_range(1) ? RSY_RESP_SLVERR : RSY_RESP_DECERR) : RSY_RESP_OKAY;
        if (burst.error) begin
          error_burst_count[burst.id]++;
          stat_error_responses++;
        end
        do @(posedge clk); while (!axi_bready && rst_n);
        if (!rst_n) begin
          axi_bvalid = 1'b0;
          continue;
        end
        outstanding--;
        if (burst.error && !burst.completion && burst.owner >= 0) begin
          foreach (all_jobs[index]) if (all_jobs[index].id == burst.owner) all_jobs[index].write_error = 1'b1;
        end
        if (burst.owner < 0 && !burst.completion) fail("candidate burst without records");
        @(negedge clk);
        axi_bvalid = 1'b0;
        axi_bid = $urandom;
        axi_bresp = $urandom;
      end
    end
  endtask

  // host: check each completion and hand the records back
  int completed_jobs;
  int head_lag_percent;
  bit doorbell_on;

  task automatic check_completion(job_c job);
    logic [2:0] status;
    logic [31:0] word;
    longint size = longint'(1) << cand_size[job.queue];
    status = job.invalid ? RSY_ST_INVALID
           : (job.kill_at >= 0 && job.kill_is_abort) ? RSY_ST_ABORTED
           : (job.kill_at >= 0) ? RSY_ST_READ_ERROR
           : job.write_error ? RSY_ST_WRITE_ERROR
           : RSY_ST_OK;
    word = mem_word(job.desc_addr);
    if (word !== {1'b1, 28'd0, status}) fail($sformatf("job %0d status word %h, expected status %0d", job.id, word, status));
    if (mem_word(job.desc_addr + 4) !== job.tag) fail($sformatf("job %0d tag", job.id));
    if (mem_word(job.desc_addr + 8) !== job.first[31:0])
      fail($sformatf("job %0d first index %0d, expected %0d", job.id, mem_word(job.desc_addr + 8), job.first));
    if (mem_word(job.desc_addr + 12) !== job.records.size())
      fail($sformatf("job %0d records %0d, expected %0d", job.id, mem_word(job.desc_addr + 12), job.records.size()));
    if (mem_word(job.desc_addr + 16) !== job.drop_spectrum)
      fail($sformatf("job %0d spectrum drops %0d, expected %0d", job.id, mem_word(job.desc_addr + 16), job.drop_spectrum));
    if (mem_word(job.desc_addr + 20) !== job.drop_interval)
      fail($sformatf("job %0d interval drops %0d, expected %0d", job.id, mem_word(job.desc_addr + 20), job.drop_interval));
    if (mem_word(job.desc_addr + 24) !== job.bin_count)
      fail($sformatf("job %0d bins %0d, expected %0d", job.id, mem_word(job.desc_addr + 24), job.bin_count));
    if (mem_word(job.desc_addr + 28) !== {8'd0, job.charge}) fail($sformatf("job %0d charge", job.id));
    for (int word_index = 8; word_index < 16; word_index++) begin
      if (mem_word(job.desc_addr + 4 * word_index) !== 32'd0) fail($sformatf("job %0d completion word %0d not zero", job.id, word_index));
    end
    foreach (job.records[index]) begin
      longint addr = cand_base[job.queue] + 16 * ((job.first + index) % size);
      record_t record = job.records[index];
      logic [31:0] expected[4];
      expected[0] = record.bin;
      expected[1] = record.sum;
      expected[2] = {job.dm, job.beam};
      expected[3] = {21'd0, 3'(record.level), 4'd0, 4'(job.queue)};
      for (int word_index = 0; word_index < 4; word_index++) begin
        if (mem_word(addr + 4 * word_index) !== expected[word_index]) begin
          fail($sformatf("job %0d record %0d word %0d reads %h, expected %h", job.id, index, word_index,
                         mem_word(addr + 4 * word_index), expected[word_index]));
        end
      end
    end
    if (job.cmpl_error) exp_halt[job.queue] = 1'b1;
    stat_status[status]++;
  endtask

  task automatic host();
    forever begin
      @(posedge clk);
      for (int slot = 0; slot < JS; slot++) begin
        if (rst_n && cand_job_done[slot]) begin
          job_c job = slot_job[slot];
          if (job == null || !slot_busy[slot]) begin
            fail($sformatf("job done on idle slot %0d", slot));
            continue;
          end
          check_completion(job);
          job.done = 1'b1;
          reserved[job.queue] -= job.quota;
          model_tail[job.queue] += job.records.size();
          jobs_done[job.queue]++;
          completed_jobs++;
          slot_busy[slot] = 1'b0;
          sched_slot_valid[slot] = 1'b0;
          sched_slot_abort[slot] = 1'b0;
          sched_slot_fail[slot] = 1'b0;
        end
      end
    end
  endtask

  // the host consumes records some time after each completion
  task automatic host_doorbell();
    forever begin
      repeat ($urandom_range(200, 20)) @(posedge clk);
      for (int queue = 0; queue < QN; queue++) begin
        if (rst_n && doorbell_on && model_head[queue] != model_tail[queue] && $urandom_range(99) >= head_lag_percent) begin
          longint target = model_tail[queue];
          reg_write(qreg(queue, RSY_QR_CAND_HEAD), target[31:0]);
          model_head[queue] = target;
        end
      end
    end
  endtask

  // queue setup over apb
  task automatic setup_queue(int queue, longint base, int size, int quota);
    cand_base[queue] = base;
    cand_size[queue] = size;
    quota_spectrum[queue] = quota;
    reg_write(qreg(queue, RSY_QR_CAND_BASE_LO), base[31:0]);
    reg_write(qreg(queue, RSY_QR_CAND_BASE_HI), {24'd0, base[39:32]});
    reg_write(qreg(queue, RSY_QR_CAND_SIZE), size);
    reg_write(qreg(queue, RSY_QR_QUOTA_SPECTRUM), quota);
    model_index[queue] = 0;
    model_tail[queue] = 0;
    model_head[queue] = 0;
  endtask

  task automatic wait_all_done();
    int waited = 0;
    while (!(issue_list.size() == 0 && driver_idle && !slot_busy[0] && !slot_busy[1])) begin
      @(posedge clk);
      waited++;
      if (waited > WATCHDOG_CYCLES) begin
        fail("cycle watchdog: jobs did not complete");
        break;
      end
    end
    repeat (20) @(posedge clk);
  endtask

  function automatic int sum_of(int values[QN]);
    int total = 0;
    foreach (values[index]) total += values[index];
    return total;
  endfunction

  // final register and credit checks
  task automatic check_counters();
    logic [31:0] data;
    if (credits != CREDITS) fail($sformatf("issue credits %0d after the run, expected %0d", credits, CREDITS));
    if (outstanding != 0) fail("write bursts still outstanding");
    for (int queue = 0; queue < QN; queue++) begin
      reg_expect(qreg(queue, RSY_QR_JOBS), jobs_done[queue], "JOBS");
      reg_expect(qreg(queue, RSY_QR_RECORDS), exp_records[queue], "RECORDS");
      reg_expect(qreg(queue, RSY_QR_DROP_SPECTRUM), exp_drop_spectrum[queue], "DROP_SPECTRUM");
      if (exact_interval) reg_expect(qreg(queue, RSY_QR_DROP_INTERVAL), exp_drop_interval[queue], "DROP_INTERVAL");
      reg_expect(qreg(queue, RSY_QR_BINS_LO), exp_bins[queue][31:0], "BINS_LO");
      reg_expect(qreg(queue, RSY_QR_BINS_HI), exp_bins[queue][63:32], "BINS_HI");
      reg_expect(qreg(queue, RSY_QR_READ_ERRORS), exp_read_errors[queue], "READ_ERRORS");
      reg_expect(qreg(queue, RSY_QR_WRITE_ERRORS), error_burst_count[queue], "WRITE_ERRORS");
      reg_expect(qreg(queue, RSY_QR_CAND_TAIL), model_tail[queue][31:0], "CAND_TAIL");
      reg_expect(qreg(queue, RSY_QR_DESC_HEAD), jobs_done[queue] & 16'hffff, "DESC_HEAD");
      reg_read(qreg(queue, RSY_QR_STATUS), data);
      if (data[RSY_QS_HALT_COMPLETION] !== exp_halt[queue]) fail($sformatf("queue %0d HALT_COMPLETION %b", queue, data[5]));
      if (cand_q_halt[queue] !== exp_halt[queue]) fail($sformatf("queue %0d cand_q_halt %b", queue, cand_q_halt[queue]));
      reg_read(qreg(queue, RSY_QR_IRQ_STATUS), data);
      if (data[RSY_QI_DONE] !== (jobs_done[queue] != 0)) fail($sformatf("queue %0d DONE interrupt %b", queue, data[0]));
      if (data[RSY_QI_ERROR] !== exp_halt[queue]) fail($sformatf("queue %0d ERROR interrupt %b", queue, data[1]));
    end
  endtask

  // register walk
  task automatic check_reset_values();
    reg_expect(RSY_REG_ID, {24'h525359, RSY_BUILD_ID}, "ID");
    reg_expect(RSY_REG_CONFIG, {8'(BEAT_BYTES), 3'd0, 5'(RSY_NBINS_W - 1), 4'(QN), 4'(LV), 8'(RSY_H)}, "CONFIG");
    reg_expect(RSY_REG_INTERVAL, 0, "INTERVAL");
    reg_expect(RSY_REG_IRQ_SUMMARY, 0, "IRQ_SUMMARY");
    for (int offset = 'h10; offset <= 'h34; offset += 4) reg_expect(offset, 0, "global counter");
    for (int queue = 0; queue < QN; queue++) begin
      reg_expect(qreg(queue, RSY_QR_CTRL), 0, "QCTRL");
      reg_expect(qreg(queue, RSY_QR_STATUS), 32'h2, "QSTATUS");
      reg_expect(qreg(queue, RSY_QR_DESC_SIZE), 1, "DESC_SIZE");
      reg_expect(qreg(queue, RSY_QR_QUANTUM), 4096, "QUANTUM");
      reg_expect(qreg(queue, RSY_QR_CAND_SIZE), 2, "CAND_SIZE");
    end
  endtask

  localparam int ZERO_RESET_COUNT = 20;
  localparam logic [6:0] ZERO_RESET_OFFSETS[ZERO_RESET_COUNT] = '{
    RSY_QR_DESC_BASE_LO, RSY_QR_DESC_BASE_HI, RSY_QR_DESC_TAIL, RSY_QR_DESC_HEAD,
    RSY_QR_CAND_BASE_LO, RSY_QR_CAND_BASE_HI, RSY_QR_CAND_HEAD, RSY_QR_CAND_TAIL,
    RSY_QR_QUOTA_SPECTRUM, RSY_QR_QUOTA_INTERVAL, RSY_QR_IRQ_STATUS, RSY_QR_IRQ_ENABLE,
    RSY_QR_JOBS, RSY_QR_BINS_LO, RSY_QR_BINS_HI, RSY_QR_RECORDS, RSY_QR_DROP_SPECTRUM,
    RSY_QR_DROP_INTERVAL, RSY_QR_READ_ERRORS, RSY_QR_WRITE_ERRORS
  };

  localparam int RO_COUNT = 11;
  localparam logic [6:0] READ_ONLY_OFFSETS[RO_COUNT] = '{
    RSY_QR_STATUS, RSY_QR_DESC_HEAD, RSY_QR_CAND_TAIL, RSY_QR_JOBS, RSY_QR_BINS_LO, RSY_QR_BINS_HI,
    RSY_QR_RECORDS, RSY_QR_DROP_SPECTRUM, RSY_QR_DROP_INTERVAL, RSY_QR_READ_ERRORS, RSY_QR_WRITE_ERRORS
  };

  task automatic register_walk();
    logic [31:0] data;
    logic [31:0] pattern;
    logic [31:0] desc_size_before;
    logic [31:0] cand_size_before;
    logic [31:0] desc_base_before;

    // reset values
    check_reset_values();
    for (int queue = 0; queue < QN; queue++) begin
      foreach (ZERO_RESET_OFFSETS[index]) reg_expect(qreg(queue, ZERO_RESET_OFFSETS[index]), 0, "queue register reset");
    end

    // read/write fields
    for (int queue = 0; queue < QN; queue++) begin
      pattern = $urandom;
      reg_write(qreg(queue, RSY_QR_DESC_BASE_LO), pattern);
      reg_expect(qreg(queue, RSY_QR_DESC_BASE_LO), pattern & 32'hffff_ffc0, "DESC_BASE_LO");
      reg_write(qreg(queue, RSY_QR_DESC_BASE_HI), pattern);
      reg_expect(qreg(queue, RSY_QR_DESC_BASE_HI), pattern & 32'hff, "DESC_BASE_HI");
      if (cand_q_desc_base[queue*RSY_AXI_AW+:RSY_AXI_AW] !== {pattern[7:0], pattern[31:6], 6'd0}) fail("cand_q_desc_base");
      reg_write(qreg(queue, RSY_QR_DESC_SIZE), 15);
      reg_expect(qreg(queue, RSY_QR_DESC_SIZE), 15, "DESC_SIZE");
      reg_write(qreg(queue, RSY_QR_DESC_SIZE), 0, 1'b1);
      reg_write(qreg(queue, RSY_QR_DESC_SIZE), 16, 1'b1);
      reg_write(qreg(queue, RSY_QR_DESC_SIZE), 32'h8000_0003, 1'b1);
      reg_expect(qreg(queue, RSY_QR_DESC_SIZE), 15, "DESC_SIZE after refused writes");
      reg_write(qreg(queue, RSY_QR_DESC_TAIL), pattern);
      reg_expect(qreg(queue, RSY_QR_DESC_TAIL), pattern & 32'hffff, "DESC_TAIL");
      if (cand_q_desc_tail[queue*16+:16] !== pattern[15:0]) fail("cand_q_desc_tail");
      reg_write(qreg(queue, RSY_QR_QUANTUM), ~pattern);
      reg_expect(qreg(queue, RSY_QR_QUANTUM), ~pattern & 32'hff_ffff, "QUANTUM");
      if (cand_q_quantum[queue*24+:24] !== ~pattern[23:0]) fail("cand_q_quantum");
      reg_write(qreg(queue, RSY_QR_CAND_BASE_LO), ~pattern);
      reg_expect(qreg(queue, RSY_QR_CAND_BASE_LO), ~pattern & 32'hffff_ffc0, "CAND_BASE_LO");
      reg_write(qreg(queue, RSY_QR_CAND_BASE_HI), ~pattern);
      reg_expect(qreg(queue, RSY_QR_CAND_BASE_HI), ~pattern & 32'hff, "CAND_BASE_HI");
      reg_write(qreg(queue, RSY_QR_CAND_SIZE), 24);
      reg_expect(qreg(queue, RSY_QR_CAND_SIZE), 24, "CAND_SIZE");
      reg_write(qreg(queue, RSY_QR_CAND_SIZE), 1, 1'b1);
      reg_write(qreg(queue, RSY_QR_CAND_SIZE), 25, 1'b1);
      reg_expect(qreg(queue, RSY_QR_CAND_SIZE), 24, "CAND_SIZE after refused writes");
      reg_write(qreg(queue, RSY_QR_CAND_HEAD), pattern);
      reg_expect(qreg(queue, RSY_QR_CAND_HEAD), pattern, "CAND_HEAD");
      reg_write(qreg(queue, RSY_QR_QUOTA_SPECTRUM), pattern);
      reg_expect(qreg(queue, RSY_QR_QUOTA_SPECTRUM), pattern & 32'hff_ffff, "QUOTA_SPECTRUM");
      reg_write(qreg(queue, RSY_QR_QUOTA_INTERVAL), ~pattern);
      reg_expect(qreg(queue, RSY_QR_QUOTA_INTERVAL), ~pattern & 32'hff_ffff, "QUOTA_INTERVAL");
      reg_write(qreg(queue, RSY_QR_IRQ_ENABLE), 32'hffff_ffff);
      reg_expect(qreg(queue, RSY_QR_IRQ_ENABLE), 32'hf, "IRQ_ENABLE");
      reg_write(qreg(queue, RSY_QR_IRQ_ENABLE), 0);

      // read-only registers refuse writes and keep their value
      foreach (READ_ONLY_OFFSETS[index]) begin
        reg_read(qreg(queue, READ_ONLY_OFFSETS[index]), data);
        reg_write(qreg(queue, READ_ONLY_OFFSETS[index]), ~data, 1'b1);
        reg_expect(qreg(queue, READ_ONLY_OFFSETS[index]), data, "read-only register after a write");
      end

      // unmapped offsets in the block
      for (int offset = 'h64; offset < 'h80; offset += 4) begin
        reg_read(qreg(queue, offset), data, 1'b1);
        reg_write(qreg(queue, offset), 32'hffff_ffff, 1'b1);
      end
    end

    // quota against ring size
    reg_write(qreg(0, RSY_QR_CAND_SIZE), 2);
    reg_write(qreg(0, RSY_QR_QUOTA_SPECTRUM), 4);
    @(negedge clk);
    if (cand_q_quota_fits[0] !== 1'b1) fail("quota of 4 does not fit a 4-record ring");
    reg_write(qreg(0, RSY_QR_QUOTA_SPECTRUM), 5);
    @(negedge clk);
    if (cand_q_quota_fits[0] !== 1'b0) fail("quota of 5 fits a 4-record ring");

    // a cand ring write zeroes head and tail
    reg_write(qreg(0, RSY_QR_CAND_HEAD), 32'h1234);
    reg_write(qreg(0, RSY_QR_CAND_SIZE), 5);
    reg_expect(qreg(0, RSY_QR_CAND_HEAD), 0, "CAND_HEAD after a CAND_SIZE write");

    // a desc ring write zeroes head and tail and pulses the ring reset
    reg_write(qreg(0, RSY_QR_DESC_TAIL), 32'h55);
    fork
      begin
        int seen = 0;
        repeat (8) begin
          @(posedge clk);
          if (cand_q_ring_reset[0]) seen++;
        end
        if (seen != 1) fail($sformatf("cand_q_ring_reset pulsed %0d cycles", seen));
      end
      reg_write(qreg(0, RSY_QR_DESC_SIZE), 4);
    join
    reg_expect(qreg(0, RSY_QR_DESC_TAIL), 0, "DESC_TAIL after a DESC_SIZE write");

    // global registers
    reg_write(RSY_REG_ID, 32'hffff_ffff, 1'b1);
    reg_write(RSY_REG_CONFIG, 32'hffff_ffff, 1'b1);
    reg_write(RSY_REG_IRQ_SUMMARY, 32'hffff_ffff, 1'b1);
    for (int offset = 'h10; offset <= 'h34; offset += 4) reg_write(offset, 32'hffff_ffff, 1'b1);
    reg_write(RSY_REG_INTERVAL, 32'hdead_beef);
    reg_expect(RSY_REG_INTERVAL, 32'hdead_beef, "INTERVAL");
    reg_write(RSY_REG_INTERVAL, 0);
    reg_read(16'h0038, data, 1'b1);
    reg_read(16'h00fc, data, 1'b1);
    reg_read(16'h0080, data, 1'b1);
    reg_write(16'h0038, 32'h1, 1'b1);
    reg_read(qreg(QN, RSY_QR_CTRL), data, 1'b1);
    reg_write(qreg(QN, RSY_QR_CTRL), 32'h1, 1'b1);
    reg_read(16'hfffc, data, 1'b1);
    reg_read(16'h0402 + 16'h0080 * 0, data, (QN <= 6));

    // bits 1:0 of the address are ignored
    reg_read(RSY_REG_ID + 16'd3, data);
    if (data !== {24'h525359, RSY_BUILD_ID}) fail("ID read with address bits 1:0 set");

    // ring registers are refused while the queue is not idle
    reg_read(qreg(1, RSY_QR_DESC_SIZE), desc_size_before);
    reg_read(qreg(1, RSY_QR_CAND_SIZE), cand_size_before);
    reg_read(qreg(1, RSY_QR_DESC_BASE_LO), desc_base_before);
    reg_write(qreg(1, RSY_QR_CTRL), 32'h1);
    if (cand_q_enable[1] !== 1'b1) fail("cand_q_enable");
    reg_expect(qreg(1, RSY_QR_STATUS), 32'h0, "QSTATUS while enabled");
    reg_write(qreg(1, RSY_QR_DESC_BASE_LO), 32'hffff_ffc0, 1'b1);
    reg_write(qreg(1, RSY_QR_DESC_BASE_HI), 32'h1, 1'b1);
    reg_write(qreg(1, RSY_QR_DESC_SIZE), 3, 1'b1);
    reg_write(qreg(1, RSY_QR_CAND_BASE_LO), 32'hffff_ffc0, 1'b1);
    reg_write(qreg(1, RSY_QR_CAND_BASE_HI), 32'h1, 1'b1);
    reg_write(qreg(1, RSY_QR_CAND_SIZE), 3, 1'b1);
    reg_write(qreg(1, RSY_QR_DESC_TAIL), 32'h7);
    reg_write(qreg(1, RSY_QR_CTRL), 32'h2);
    if (cand_q_drain[1] !== 1'b1 || cand_q_enable[1] !== 1'b0) fail("cand_q_drain");
    sched_q_idle[1] = 1'b0;
    sched_q_busy[1] = 1'b1;
    reg_expect(qreg(1, RSY_QR_STATUS), 32'h1, "QSTATUS while busy");
    reg_write(qreg(1, RSY_QR_CAND_SIZE), 3, 1'b1);
    reg_expect(qreg(1, RSY_QR_DESC_SIZE), desc_size_before, "DESC_SIZE after refused writes");
    reg_expect(qreg(1, RSY_QR_CAND_SIZE), cand_size_before, "CAND_SIZE after refused writes");
    reg_expect(qreg(1, RSY_QR_DESC_BASE_LO), desc_base_before, "DESC_BASE_LO after refused writes");
    sched_q_idle[1] = 1'b1;
    sched_q_busy[1] = 1'b0;
    reg_write(qreg(1, RSY_QR_CTRL), 32'h0);

    // abort pulse, abort done and its interrupt
    fork
      begin
        int seen = 0;
        repeat (8) begin
          @(posedge clk);
          if (cand_q_abort[2]) seen++;
        end
        if (seen != 1) fail($sformatf("cand_q_abort pulsed %0d cycles", seen));
      end
      reg_write(qreg(2, RSY_QR_CTRL), 32'h5);
    join
    reg_expect(qreg(2, RSY_QR_CTRL), 32'h1, "QCTRL after an abort write");
    @(negedge clk);
    sched_q_abort_done[2] = 1'b1;
    @(negedge clk);
    reg_expect(qreg(2, RSY_QR_STATUS) , 32'h8, "QSTATUS with ABORT_DONE");
    reg_expect(qreg(2, RSY_QR_IRQ_STATUS), 32'h8, "ABORT_DONE interrupt");
    reg_write(qreg(2, RSY_QR_CTRL), 32'h1);
    reg_expect(qreg(2, RSY_QR_STATUS), 32'h0, "ABORT_DONE cleared by an enable write");
    sched_q_abort_done[2] = 1'b0;
    @(negedge clk);
    sched_q_abort_done[2] = 1'b1;
    @(negedge clk);
    reg_expect(qreg(2, RSY_QR_STATUS), 32'h8, "QSTATUS with a second ABORT_DONE");
    reg_write(qreg(2, RSY_QR_CTRL), 32'h4);
    reg_expect(qreg(2, RSY_QR_STATUS), 32'h2, "ABORT_DONE cleared by an abort write");
    sched_q_abort_done[2] = 1'b0;
    reg_write(qreg(2, RSY_QR_CTRL), 32'h0);

    // interrupts: enable, level, W1C, summary
    if (irq !== '0) fail("irq high before enable");
    reg_write(qreg(2, RSY_QR_IRQ_ENABLE), 32'h8);
    @(negedge clk);
    if (irq[2] !== 1'b1) fail("irq[2] not raised by ABORT_DONE");
    reg_expect(RSY_REG_IRQ_SUMMARY, 32'h4, "IRQ_SUMMARY");
    reg_write(qreg(2, RSY_QR_IRQ_STATUS), 32'h7);
    reg_expect(qreg(2, RSY_QR_IRQ_STATUS), 32'h8, "IRQ_STATUS after clearing other bits");
    reg_write(qreg(2, RSY_QR_IRQ_STATUS), 32'h8);
    reg_expect(qreg(2, RSY_QR_IRQ_STATUS), 32'h0, "IRQ_STATUS after W1C");
    @(negedge clk);
    if (irq[2] !== 1'b0) fail("irq[2] still high after W1C");

    // drained edge in the same cycle as the clearing write leaves the bit set
    sched_q_drained[3 % QN] = 1'b1;
    repeat (2) @(negedge clk);
    reg_expect(qreg(3 % QN, RSY_QR_IRQ_STATUS), 32'h4, "DRAINED interrupt");
    reg_expect(qreg(3 % QN, RSY_QR_STATUS), 32'h6, "QSTATUS with DRAINED");
    sched_q_drained[3 % QN] = 1'b0;
    repeat (2) @(negedge clk);
    fork
      reg_write(qreg(3 % QN, RSY_QR_IRQ_STATUS), 32'h4);
      begin
        // the write takes effect on the edge that ends its second access cycle
        @(posedge apb_penable);
        @(negedge clk);
        sched_q_drained[3 % QN] = 1'b1;
      end
    join
    reg_expect(qreg(3 % QN, RSY_QR_IRQ_STATUS), 32'h4, "DRAINED event in the cycle of its W1C");
    sched_q_drained[3 % QN] = 1'b0;

    // descriptor error halts the queue until a desc ring write
    // the error input stays high across the clearing write
    @(negedge clk);
    sched_q_desc_error[0] = 1'b1;
    @(negedge clk);
    reg_expect(qreg(0, RSY_QR_STATUS), 32'h12, "QSTATUS with HALT_DESC");
    reg_expect(qreg(0, RSY_QR_IRQ_STATUS), 32'h2, "ERROR interrupt from HALT_DESC");
    reg_write(qreg(0, RSY_QR_DESC_BASE_LO), 32'h40);
    repeat (2) @(negedge clk);
    sched_q_desc_error[0] = 1'b0;
    reg_expect(qreg(0, RSY_QR_STATUS), 32'h2, "HALT_DESC cleared by a desc ring write");

    // counters and LO/HI capture
    @(negedge clk);
    pref_count_burst = 1'b1;
    rtn_count_beat = 1'b1;
    lkp_count_busy = 1'b1;
    lkp_count_stall_lane = 1'b1;
    lkp_count_stall_credit = 1'b1;
    repeat (37) @(negedge clk);
    pref_count_burst = 1'b0;
    rtn_count_beat = 1'b0;
    lkp_count_busy = 1'b0;
    lkp_count_stall_lane = 1'b0;
    lkp_count_stall_credit = 1'b0;
    for (int offset = 'h10; offset <= 'h30; offset += 8) begin
      reg_expect(offset, 37, "global counter LO");
      reg_expect(offset + 4, 0, "global counter HI");
    end
    check_counter_capture();
  endtask

  // the counter is preset near a carry to see that HI comes from the LO read
  task automatic check_counter_capture();
    logic [31:0] low;
    logic [31:0] high;
    @(negedge clk);
    u_dut.u_regs.u_busy.low_q = 32'hffff_ffe0;
    u_dut.u_regs.u_busy.high_q = 32'd1;
    lkp_count_busy = 1'b1;
    reg_read(RSY_REG_BUSY_LO, low);
    repeat (40) @(negedge clk);
    reg_read(RSY_REG_BUSY_HI, high);
    if (high !== 32'd1 || low < 32'hffff_ffe0) fail($sformatf("BUSY read as %h_%h across a carry", high, low));
    reg_read(RSY_REG_BUSY_LO, low);
    reg_read(RSY_REG_BUSY_HI, high);
    if (high !== 32'd2 || low > 32'd100) fail($sformatf("BUSY read as %h_%h after the carry", high, low));
    lkp_count_busy = 1'b0;
  endtask

  // traffic tests
  task automatic traffic_setup(int size_log2);
    for (int queue = 0; queue < QN; queue++) begin
      desc_base[queue] = DESC_REGION + 64'h10_0000 * queue;
      desc_size[queue] = 4;
      // the ring starts half way into a 4 KB page so bursts split at the page end
      setup_queue(queue, 64'h10_0000_0000 + 64'h100_0000 * queue + 64'h800 + 64'h40 * queue,
                  size_log2, 1 << (size_log2 - 2));
    end
  endtask

  task automatic run_jobs(int count, int max_bins, int density_max, int kill_percent, int invalid_percent,
                          int cmpl_error_percent);
    for (int index = 0; index < count; index++) begin
      int queue = $urandom_range(QN - 1);
      int kill_at = -1;
      bit invalid = ($urandom_range(99) < invalid_percent);
      int nbins = $urandom_range(max_bins, 1);
      job_c job;
      if (!invalid && $urandom_range(99) < kill_percent) kill_at = $urandom_range(nbins - 1);
      job = make_job(queue, nbins, $urandom_range(density_max, density_min), invalid, kill_at, $urandom_range(1),
                     ($urandom_range(99) < cmpl_error_percent));
      dispatch(job);
    end
    wait_all_done();
  endtask

  task automatic reset_model();
    for (int queue = 0; queue < QN; queue++) begin
      model_index[queue] = 0;
      model_tail[queue] = 0;
      model_head[queue] = 0;
      interval_count[queue] = 0;
      jobs_done[queue] = 0;
      desc_slot[queue] = 0;
      exp_records[queue] = 0;
      exp_drop_spectrum[queue] = 0;
      exp_drop_interval[queue] = 0;
      exp_bins[queue] = 0;
      exp_read_errors[queue] = 0;
      exp_halt[queue] = 0;
      reserved[queue] = 0;
      error_burst_count[queue] = 0;
      cand_error_percent[queue] = 0;
      quota_interval[queue] = 0;
    end
    interval_on = 1'b0;
    exact_interval = 1'b1;
  endtask

  task automatic drive_idle();
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    axi_bvalid = 1'b0;
    axi_bid = '0;
    axi_bresp = '0;
    peak_valid = 1'b0;
    peak_slot = 1'b0;
    peak_bin = '0;
    peak_last = 1'b0;
    peak_nodata = 1'b0;
    peak_hit = '0;
    peak_sum = '0;
    sched_disp_valid = 1'b0;
    sched_disp_slot = 1'b0;
    sched_disp_queue = '0;
    sched_disp_quota = '0;
    sched_slot_valid = '0;
    sched_slot_queue = '0;
    sched_slot_quota = '0;
    sched_slot_beam = '0;
    sched_slot_dm = '0;
    sched_slot_tag = '0;
    sched_slot_desc_addr = '0;
    sched_slot_invalid = '0;
    sched_slot_abort = '0;
    sched_slot_fail = '0;
    lkp_charge_valid = 1'b0;
    lkp_charge_slot = 1'b0;
    lkp_charge_cycles = '0;
    sched_q_idle = '1;
    sched_q_busy = '0;
    sched_q_drained = '0;
    sched_q_abort_done = '0;
    sched_q_desc_error = '0;
    pref_count_burst = 1'b0;
    rtn_count_beat = 1'b0;
    lkp_count_busy = 1'b0;
    lkp_count_stall_lane = 1'b0;
    lkp_count_stall_credit = 1'b0;
  endtask

  // reset behaviour of the ports
  always @(posedge clk) begin
    if (!rst_n) begin
      if (axi_awvalid || axi_wvalid || axi_bready || apb_pready) fail("port active in reset");
    end
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name) && !$value$plusargs("test=%s", test_name))
      test_name = "basic";
    drive_idle();
    reset_model();
    credits = CREDITS;
    gap_percent = 20;
    density_min = 0;
    aw_ready_percent = 70;
    w_ready_percent = 70;
    b_max_latency = 40;
    head_lag_percent = 30;
    outstanding = 0;
    next_job_id = 0;
    next_slot = 0;
    completed_jobs = 0;
    doorbell_on = 1'b1;
    // make a falling edge at time zero so that the asynchronous reset acts on a random start state
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    fork
      drive_items();
      respond_b();
      host();
    join_none

    // an access in the first cycle after release
    reg_expect(RSY_REG_ID, {24'h525359, RSY_BUILD_ID}, "ID right after reset");

    case (test_name)
      "regs": begin
        register_walk();
      end
      "basic": begin
        traffic_setup(8);
        fork host_doorbell(); join_none
        run_jobs(24, 300, 40, 0, 0, 0);
        check_counters();
      end
      "dense": begin
        // every level of every bin is a candidate, so records outrun one beat per cycle
        gap_percent = 0;
        density_min = 100;
        aw_ready_percent = 90;
        w_ready_percent = 90;
        traffic_setup(14);
        for (int queue = 0; queue < QN; queue++) begin
          quota_spectrum[queue] = 1 << 10;
          reg_write(qreg(queue, RSY_QR_QUOTA_SPECTRUM), quota_spectrum[queue]);
        end
        fork host_doorbell(); join_none
        run_jobs(10, 180, 100, 0, 0, 0);
        check_counters();
      end
      "quota": begin
        traffic_setup(6);
        fork host_doorbell(); join_none
        for (int queue = 0; queue < QN; queue++) begin
          quota_spectrum[queue] = 3 + queue;
          reg_write(qreg(queue, RSY_QR_QUOTA_SPECTRUM), quota_spectrum[queue]);
        end
        run_jobs(20, 60, 60, 0, 0, 0);
        quota_edge_jobs();
        check_counters();
      end
      "interval": begin
        traffic_setup(8);
        fork host_doorbell(); join_none
        interval_on = 1'b1;
        for (int queue = 0; queue < QN; queue++) begin
          // the last queue keeps QUOTA_INTERVAL at 0, which means no limit
          quota_interval[queue] = (queue == QN - 1) ? 0 : 10 * (queue + 1);
          reg_write(qreg(queue, RSY_QR_QUOTA_INTERVAL), quota_interval[queue]);
        end
        reg_write(RSY_REG_INTERVAL, 32'h7fff_ffff);
        run_jobs(16, 120, 50, 0, 0, 0);
        interval_edge_jobs();
        interval_boundary_jobs();
        check_counters();
      end
      "interval_write": begin
        traffic_setup(8);
        fork host_doorbell(); join_none
        interval_on = 1'b1;
        quota_change_at_boundary();
        check_counters();
      end
      "errors": begin
        traffic_setup(8);
        fork host_doorbell(); join_none
        for (int queue = 0; queue < QN; queue++) cand_error_percent[queue] = (queue == 1) ? 30 : 0;
        run_jobs(24, 200, 40, 30, 15, 0);
        error_on_completion();
        check_counters();
        reg_write(qreg(2 % QN, RSY_QR_DESC_BASE_LO), 32'h1000);
        reg_expect(qreg(2 % QN, RSY_QR_STATUS), 32'h2, "HALT_COMPLETION after a desc ring write");
        if (cand_q_halt[2 % QN] !== 1'b0) fail("cand_q_halt after a desc ring write");
      end
      "reset": begin
        traffic_setup(8);
        fork host_doorbell(); join_none
        for (int round = 0; round < 3; round++) begin
          fork
            begin
              fork
                run_jobs(200, 200, 60, 10, 10, 0);
                repeat ($urandom_range(1500, 300)) @(negedge clk);
              join_any
              disable fork;
            end
          join
          mid_traffic_reset();
          traffic_setup(8);
        end
        run_jobs(12, 200, 60, 10, 10, 0);
        check_counters();
      end
      "ring": begin
        // half-ring quotas and a slow host keep dispatch waiting for ring credit
        head_lag_percent = 80;
        traffic_setup(6);
        for (int queue = 0; queue < QN; queue++) begin
          quota_spectrum[queue] = 32;
          reg_write(qreg(queue, RSY_QR_QUOTA_SPECTRUM), 32);
        end
        fork host_doorbell(); join_none
        run_jobs(30, 120, 70, 0, 0, 0);
        back_to_back_reservations();
        check_counters();
      end
      "random": begin
        gap_percent = $urandom_range(60);
        aw_ready_percent = $urandom_range(100, 20);
        w_ready_percent = $urandom_range(100, 20);
        b_max_latency = $urandom_range(100, 1);
        traffic_setup($urandom_range(9, 5));
        fork host_doorbell(); join_none
        for (int queue = 0; queue < QN; queue++) cand_error_percent[queue] = $urandom_range(10);
        if ($urandom_range(1)) begin
          // one interval over the whole run, so that the model can follow it exactly
          interval_on = 1'b1;
          for (int queue = 0; queue < QN; queue++) begin
            quota_interval[queue] = $urandom_range(1) ? 0 : $urandom_range(400, 5);
            reg_write(qreg(queue, RSY_QR_QUOTA_INTERVAL), quota_interval[queue]);
          end
          reg_write(RSY_REG_INTERVAL, 32'h7fff_ffff);
        end
        run_jobs(40, 250, 80, 15, 10, 0);
        check_counters();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (10) @(negedge clk);
    $display("stats: records=%0d spectrum_drops=%0d interval_drops=%0d bursts=%0d beats=%0d partial_beats=%0d",
             sum_of(exp_records), sum_of(exp_drop_spectrum), sum_of(exp_drop_interval), stat_bursts, stat_beats,
             stat_partial_beats);
    $display("stats: page_end_bursts=%0d ring_end_bursts=%0d 16_beat_bursts=%0d error_responses=%0d",
             stat_page_ends, stat_ring_ends, stat_long_bursts, stat_error_responses);
    $display("stats: dispatches that waited for ring credit=%0d", stat_reserve_waits);
    if (stat_beats > 1) begin
      $display("stats: records per cycle from the first to the last candidate beat=%0.2f",
               real'(sum_of(exp_records)) / real'(stat_last_beat_cycle - stat_first_beat_cycle + 1));
    end
    $display("stats: status ok=%0d invalid=%0d read_error=%0d write_error=%0d aborted=%0d", stat_status[0],
             stat_status[1], stat_status[2], stat_status[3], stat_status[4]);
    if (errors == 0) $display("TEST %s PASS jobs=%0d cycles=%0d", test_name, completed_jobs, cycle);
    else $display("FAIL %s errors=%0d", test_name, errors);
    $finish;
  end

  // the quota runs out inside the last item, and exactly on its last hit
  task automatic quota_edge_jobs();
    job_c job;
    quota_spectrum[0] = 2;
    reg_write(qreg(0, RSY_QR_QUOTA_SPECTRUM), 2);
    job = make_last_heavy_job(0, 2);
    dispatch(job);
    quota_spectrum[0] = LV + 1;
    reg_write(qreg(0, RSY_QR_QUOTA_SPECTRUM), LV + 1);
    job = make_last_heavy_job(0, 1);
    dispatch(job);
    wait_all_done();
  endtask

  function automatic job_c make_last_heavy_job(int queue, int hits_before);
    job_c job;
    int spectrum_accepted = 0;
    job = new();
    job.id = next_job_id++;
    job.queue = queue;
    job.nbins = 8;
    job.quota = quota_spectrum[queue];
    job.tag = $urandom;
    job.beam = $urandom;
    job.dm = $urandom;
    job.desc_addr = desc_base[queue] + 64 * (desc_slot[queue] % (1 << desc_size[queue]));
    desc_slot[queue]++;
    job.kill_at = -1;
    job.charge = $urandom;
    job.first = model_index[queue];
    for (int bin = 0; bin < 8; bin++) begin
      item_t item;
      item.bin = bin;
      item.last = (bin == 7);
      item.nodata = 1'b0;
      item.hit = (bin == 7) ? '1 : ((bin < hits_before) ? 1 : 0);
      for (int level = 0; level < LV; level++) item.sum[level*SUM_W+:SUM_W] = $urandom;
      job.items.push_back(item);
    end
    foreach (job.items[index]) begin
      job.bin_count++;
      for (int level = 0; level < LV; level++) begin
        if (!job.items[index].hit[level]) continue;
        if (spectrum_accepted == job.quota) job.drop_spectrum++;
        else begin
          record_t record;
          record.bin = job.items[index].bin;
          record.sum = job.items[index].sum[level*SUM_W+:SUM_W];
          record.level = level + 1;
          job.records.push_back(record);
          spectrum_accepted++;
        end
      end
    end
    model_index[queue] += job.records.size();
    exp_records[queue] += job.records.size();
    exp_drop_spectrum[queue] += job.drop_spectrum;
    exp_bins[queue] += job.bin_count;
    return job;
  endfunction

  // equal spectrum and interval room, where the spectrum quota is checked first, then a dry interval
  task automatic interval_edge_jobs();
    job_c job;
    quota_spectrum[0] = 3;
    quota_interval[0] = 3;
    reg_write(qreg(0, RSY_QR_QUOTA_SPECTRUM), 3);
    reg_write(qreg(0, RSY_QR_QUOTA_INTERVAL), 3);
    reg_write(RSY_REG_INTERVAL, 32'h7fff_fffe);
    for (int queue = 0; queue < QN; queue++) interval_count[queue] = 0;
    job = make_job(0, 4, 100, 1'b0, -1, 1'b0, 1'b0);
    dispatch(job);
    job = make_job(0, 4, 100, 1'b0, -1, 1'b0, 1'b0);
    dispatch(job);
    wait_all_done();
  endtask

  // a job before and a job after an interval boundary each get the full interval quota
  task automatic interval_boundary_jobs();
    job_c job;
    int start;
    quota_spectrum[0] = 8;
    quota_interval[0] = 2;
    reg_write(qreg(0, RSY_QR_QUOTA_SPECTRUM), 8);
    reg_write(qreg(0, RSY_QR_QUOTA_INTERVAL), 2);
    reg_write(RSY_REG_INTERVAL, 2000);
    start = cycle;
    for (int queue = 0; queue < QN; queue++) interval_count[queue] = 0;
    job = make_job(0, 2, 100, 1'b0, -1, 1'b0, 1'b0);
    dispatch(job);
    wait_all_done();
    if (cycle - start > 1800) fail("first interval job ran past its interval");
    while (cycle - start < 2200) @(negedge clk);
    for (int queue = 0; queue < QN; queue++) interval_count[queue] = 0;
    job = make_job(0, 2, 100, 1'b0, -1, 1'b0, 1'b0);
    dispatch(job);
    wait_all_done();
    if (cycle - start > 3800) fail("second interval job ran past its interval");
    reg_write(RSY_REG_INTERVAL, 0);
  endtask

  // a QUOTA_INTERVAL change swept over the cycles around an interval boundary: whichever side
  // of the boundary it lands on, the new interval must accept exactly the new quota
  task automatic quota_change_at_boundary();
    localparam int PERIOD = 2000;
    job_c job;
    int start;
    quota_spectrum[0] = 64;
    reg_write(qreg(0, RSY_QR_QUOTA_SPECTRUM), 64);
    for (int offset = -8; offset <= 8; offset++) begin
      for (int rising = 0; rising < 2; rising++) begin
        int old_quota = rising ? 3 : 12;
        int new_quota = rising ? 12 : 3;
        reg_write(qreg(0, RSY_QR_QUOTA_INTERVAL), old_quota);
        reg_write(RSY_REG_INTERVAL, PERIOD);
        start = cycle;
        while (cycle - start < PERIOD + offset) @(negedge clk);
        reg_write(qreg(0, RSY_QR_QUOTA_INTERVAL), new_quota);
        repeat (16) @(negedge clk);
        quota_interval[0] = new_quota;
        interval_count[0] = 0;
        job = make_job(0, 8, 100, 1'b0, -1, 1'b0, 1'b0);
        dispatch(job);
        wait_all_done();
        if (cycle - start > 2 * PERIOD)
          fail($sformatf("quota change at offset %0d: job ran into the next interval", offset));
      end
    end
    reg_write(RSY_REG_INTERVAL, 0);
  endtask

  // the second of two back-to-back dispatches must see the first one's reservation
  task automatic back_to_back_reservations();
    job_c first_job;
    job_c second_job;
    int waited = 0;
    while (model_head[0] != model_tail[0] && waited < WATCHDOG_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    quota_spectrum[0] = 48;
    reg_write(qreg(0, RSY_QR_QUOTA_SPECTRUM), 48);
    repeat (4) @(negedge clk);
    first_job = make_job(0, 16, 20, 1'b0, -1, 1'b0, 1'b0);
    second_job = make_job(0, 16, 20, 1'b0, -1, 1'b0, 1'b0);
    dispatch(first_job);
    dispatch(second_job);
    wait_all_done();
  endtask

  // an error response on a completion write halts the queue but still advances it
  task automatic error_on_completion();
    job_c job;
    job = make_job(2 % QN, 40, 30, 1'b0, -1, 1'b0, 1'b1);
    dispatch(job);
    wait_all_done();
  endtask

  // reset in the middle of traffic, then an access in the first cycle after release
  task automatic mid_traffic_reset();
    doorbell_on = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat ($urandom_range(8, 2)) @(negedge clk);
    issue_list.delete();
    all_jobs.delete();
    aw_list.delete();
    b_list.delete();
    b_delay.delete();
    memory.delete();
    outstanding = 0;
    for (int slot = 0; slot < JS; slot++) begin
      slot_busy[slot] = 1'b0;
      slot_job[slot] = null;
    end
    next_slot = 0;
    credits = CREDITS;
    reset_model();
    sched_disp_valid = 1'b0;
    sched_slot_valid = '0;
    sched_slot_abort = '0;
    sched_slot_fail = '0;
    peak_valid = 1'b0;
    lkp_charge_valid = 1'b0;
    axi_bvalid = 1'b0;
    rst_n = 1'b1;
    reg_expect(RSY_REG_ID, {24'h525359, RSY_BUILD_ID}, "ID in the first cycle after reset");
    for (int queue = 0; queue < QN; queue++) begin
      reg_expect(qreg(queue, RSY_QR_CAND_TAIL), 0, "CAND_TAIL after reset");
      reg_expect(qreg(queue, RSY_QR_RECORDS), 0, "RECORDS after reset");
      reg_expect(qreg(queue, RSY_QR_CAND_SIZE), 2, "CAND_SIZE after reset");
    end
    doorbell_on = 1'b1;
  endtask

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle > 20 * WATCHDOG_CYCLES) begin
      $error("cycle watchdog expired");
      $finish;
    end
  end

endmodule

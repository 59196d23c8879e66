module rsy_datapath_sum_tb;
  `include "rsy_params.vh"

  localparam H = RSY_H;
  localparam LV = RSY_LEVELS;
  localparam PW = RSY_P_W;
  localparam SW = RSY_SUM_W;
  localparam BW = RSY_BIN_W;
  localparam JS = RSY_JOB_SLOTS;
  localparam int WATCHDOG = 2000000;

  typedef struct {
    bit slot;
    int unsigned bin;
    bit last;
    bit nodata;
    int unsigned sum[LV];
    bit hit[LV];
  } item_t;

  typedef struct {
    int unsigned nbins;
    int unsigned real_bins;
    bit killed;
    int unsigned window;
    int unsigned thresh[LV];
    int unsigned mode;
  } job_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic term_valid;
  logic term_slot;
  logic [BW-1:0] term_bin;
  logic term_last;
  logic term_nodata;
  logic [H*PW-1:0] term_data;
  logic [JS*LV*RSY_THR_W-1:0] slot_thresh;
  logic [JS*RSY_WIN_W-1:0] slot_window;

  wire hsum_valid;
  wire hsum_slot;
  wire [BW-1:0] hsum_bin;
  wire hsum_last;
  wire hsum_nodata;
  wire [LV*SW-1:0] hsum_sum;
  wire [LV-1:0] peak_valid;
  wire [LV-1:0] peak_slot;
  wire [LV*BW-1:0] peak_bin;
  wire [LV-1:0] peak_last;
  wire [LV-1:0] peak_nodata;
  wire [LV-1:0] peak_hit;
  wire [LV*SW-1:0] peak_sum;

  rsy_hsum u_hsum (
    .clk            (clk),
    .rst_n          (rst_n),
    .lkp_term_valid (term_valid),
    .lkp_term_slot  (term_slot),
    .lkp_term_bin   (term_bin),
    .lkp_term_last  (term_last),
    .lkp_term_nodata(term_nodata),
    .lkp_term_data  (term_data),
    .hsum_valid     (hsum_valid),
    .hsum_slot      (hsum_slot),
    .hsum_bin       (hsum_bin),
    .hsum_last      (hsum_last),
    .hsum_nodata    (hsum_nodata),
    .hsum_sum       (hsum_sum)
  );

  genvar level;
  generate
    for (level = 0; level < LV; level = level + 1) begin : g_peak
      wire [JS*RSY_THR_W-1:0] thresh;

      assign thresh = {
        slot_thresh[(LV+level)*RSY_THR_W+:RSY_THR_W], slot_thresh[level*RSY_THR_W+:RSY_THR_W]
      };

      rsy_peak u_peak (
        .clk              (clk),
        .rst_n            (rst_n),
        .hsum_valid       (hsum_valid),
        .hsum_slot        (hsum_slot),
        .hsum_bin         (hsum_bin),
        .hsum_last        (hsum_last),
        .hsum_nodata      (hsum_nodata),
        .hsum_sum         (hsum_sum[level*SW+:SW]),
        .sched_slot_thresh(thresh),
        .sched_slot_window(slot_window),
        .peak_valid       (peak_valid[level]),
        .peak_slot        (peak_slot[level]),
        .peak_bin         (peak_bin[level*BW+:BW]),
        .peak_last        (peak_last[level]),
        .peak_nodata      (peak_nodata[level]),
        .peak_hit         (peak_hit[level]),
        .peak_sum         (peak_sum[level*SW+:SW])
      );
    end
  endgenerate

  // reference, written from the specification's math and peak rules
  function automatic int unsigned level_sum(input logic [H*PW-1:0] terms, input int level_number);
    int unsigned harmonics;
    int unsigned total;
    harmonics = 1 << level_number;
    total = 0;
    for (int h = 1; h <= harmonics; h++) begin
      total += terms[(h*(H/harmonics)-1)*PW+:PW];
    end
    return total;
  endfunction

  function automatic bit is_peak(ref int unsigned sums[$], input int unsigned real_bins,
                                 input int unsigned k, input int unsigned width,
                                 input int unsigned thresh);
    int low;
    if (sums[k] <= thresh) return 1'b0;
    low = int'(k) - int'(width / 2);
    for (int j = low; j < low + int'(width); j++) begin
      if (j == int'(k) || j < 0 || j >= int'(real_bins)) continue;
      if (j < int'(k) && !(sums[k] > sums[j])) return 1'b0;
      if (j > int'(k) && !(sums[k] >= sums[j])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // stimulus
  item_t expected_hsum[$];
  item_t expected_peak[$];
  job_t jobs[$];
  int unsigned jobs_out;
  int unsigned items_out;
  int unsigned errors;
  int unsigned hits[LV];
  int unsigned window_jobs[9];
  int unsigned gap_percent;
  int unsigned cycle;

  function automatic logic [PW-1:0] pick_term(input int unsigned mode, input int unsigned k,
                                               input int unsigned h, input int unsigned shape[$]);
    case (mode)
      0: return PW'($urandom);
      1: return PW'($urandom_range(2));
      2: return PW'($urandom_range(1) * 65535);
      default: return PW'(shape[k]);
    endcase
  endfunction

  // every cycle drives the inputs once, so no two drives of one cycle race
  task automatic idle_cycle();
    term_valid <= 1'b0;
    term_data <= {H * PW{1'bx}};
    @(posedge clk);
  endtask

  task automatic wait_slot_free(input int unsigned job_number);
    // job n-2 used the same slot and must have left every peak unit
    while (job_number >= 2 && jobs_out < job_number - 1) idle_cycle();
  endtask

  task automatic run_job(input job_t job, input int unsigned job_number,
                         input int unsigned shape[$]);
    int unsigned sums[LV][$];
    logic [H*PW-1:0] terms[$];
    int unsigned items;
    bit slot;

    slot = job_number[0];
    wait_slot_free(job_number);

    for (int l = 0; l < LV; l++) begin
      slot_thresh[(int'(slot)*LV+l)*RSY_THR_W+:RSY_THR_W] <= RSY_THR_W'(job.thresh[l]);
    end
    slot_window[int'(slot)*RSY_WIN_W+:RSY_WIN_W] <= RSY_WIN_W'(job.window);
    window_jobs[job.window]++;

    for (int k = 0; k < int'(job.real_bins); k++) begin
      logic [H*PW-1:0] t;
      for (int h = 1; h <= H; h++) t[(h-1)*PW+:PW] = pick_term(job.mode, k, h, shape);
      terms.push_back(t);
      for (int l = 0; l < LV; l++) sums[l].push_back(level_sum(t, l + 1));
    end

    items = job.real_bins + ((job.killed || job.nbins == 0) ? 1 : 0);
    for (int k = 0; k < int'(items); k++) begin
      item_t item;
      item.slot = slot;
      item.bin = k;
      item.nodata = (k >= int'(job.real_bins));
      item.last = (k == int'(items) - 1);
      for (int l = 0; l < LV; l++) begin
        item.sum[l] = item.nodata ? 0 : sums[l][k];
        item.hit[l] = item.nodata ? 1'b0 :
            is_peak(sums[l], job.real_bins, k, job.window, job.thresh[l]);
        if (item.hit[l]) hits[l]++;
      end
      expected_hsum.push_back(item);
      expected_peak.push_back(item);
    end

    for (int k = 0; k < int'(items); k++) begin
      // gaps inside a job, and one forced right after the first bin
      while ($urandom_range(99) < gap_percent || (k == 1 && $urandom_range(3) == 0)) begin
        idle_cycle();
      end
      term_valid <= 1'b1;
      term_slot <= slot;
      term_bin <= BW'(k);
      term_last <= (k == int'(items) - 1);
      term_nodata <= (k >= int'(job.real_bins));
      term_data <= (k < int'(job.real_bins)) ? terms[k] : {H * PW{1'bx}};
      @(posedge clk);
    end
  endtask

  // checks
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (cycle > WATCHDOG) begin
        $error("watchdog: %0d cycles", cycle);
        $finish;
      end

      if (hsum_valid) begin
        item_t want;
        if (expected_hsum.size() == 0) begin
          $error("hsum item with none expected");
          errors++;
        end else begin
          want = expected_hsum.pop_front();
          if (hsum_slot !== want.slot || hsum_bin !== BW'(want.bin) ||
              hsum_last !== want.last || hsum_nodata !== want.nodata) begin
            $error("hsum item slot %0d bin %0d last %0d nodata %0d, expected %0d %0d %0d %0d",
                   hsum_slot, hsum_bin, hsum_last, hsum_nodata, want.slot, want.bin,
                   want.last, want.nodata);
            errors++;
          end
          for (int l = 0; l < LV; l++) begin
            if (!want.nodata && hsum_sum[l*SW+:SW] !== SW'(want.sum[l])) begin
              $error("hsum bin %0d level %0d sum %0d, expected %0d", want.bin, l + 1,
                     hsum_sum[l*SW+:SW], want.sum[l]);
              errors++;
            end
          end
        end
      end

      for (int l = 1; l < LV; l++) begin
        if (peak_valid[l] !== peak_valid[0] || (peak_valid[0] &&
            (peak_slot[l] !== peak_slot[0] || peak_bin[l*BW+:BW] !== peak_bin[BW-1:0] ||
             peak_last[l] !== peak_last[0] || peak_nodata[l] !== peak_nodata[0]))) begin
          $error("peak level %0d out of step with level 1", l + 1);
          errors++;
        end
      end

      if (peak_valid[0]) begin
        item_t want;
        if (expected_peak.size() == 0) begin
          $error("peak item with none expected");
          errors++;
        end else begin
          want = expected_peak.pop_front();
          items_out++;
          if (peak_slot[0] !== want.slot || peak_bin[BW-1:0] !== BW'(want.bin) ||
              peak_last[0] !== want.last || peak_nodata[0] !== want.nodata) begin
            $error("peak item slot %0d bin %0d last %0d nodata %0d, expected %0d %0d %0d %0d",
                   peak_slot[0], peak_bin[BW-1:0], peak_last[0], peak_nodata[0], want.slot,
                   want.bin, want.last, want.nodata);
            errors++;
          end
          for (int l = 0; l < LV; l++) begin
            if (peak_hit[l] !== want.hit[l] ||
                (!want.nodata && peak_sum[l*SW+:SW] !== SW'(want.sum[l]))) begin
              $error("peak bin %0d level %0d hit %0d sum %0d, expected %0d %0d", want.bin,
                     l + 1, peak_hit[l], peak_sum[l*SW+:SW], want.hit[l], want.sum[l]);
              errors++;
            end
          end
          if (want.last) jobs_out++;
        end
      end
    end
  end

  // jobs
  function automatic job_t random_job(input int unsigned mode);
    job_t job;
    int unsigned size_class;
    job.mode = mode;
    job.window = $urandom_range(8, 1);
    size_class = $urandom_range(9);
    if (size_class == 0) job.nbins = 0;
    else if (size_class < 4) job.nbins = $urandom_range(12, 1);
    else if (size_class < 8) job.nbins = $urandom_range(64, 13);
    else job.nbins = $urandom_range(400, 65);
    job.killed = (job.nbins != 0) && ($urandom_range(6) == 0);
    job.real_bins = job.killed ? $urandom_range(job.nbins - 1) : job.nbins;
    for (int l = 0; l < LV; l++) begin
      int unsigned harmonics;
      harmonics = 2 << l;
      case ($urandom_range(3))
        0: job.thresh[l] = 0;
        1: job.thresh[l] = (mode == 0) ? harmonics * 32768 : harmonics;
        2: job.thresh[l] = $urandom_range((1 << RSY_THR_W) - 1);
        default: job.thresh[l] = (mode == 0) ? $urandom_range(harmonics * 65535) :
            $urandom_range(harmonics * 2);
      endcase
    end
    return job;
  endfunction

  int unsigned job_number;
  int unsigned seed_jobs;
  int unsigned empty_shape[$];

  // a lone peak with one rival at offset d, the same height or one higher
  task automatic edge_jobs();
    for (int width = 1; width <= 8; width++) begin
      for (int offset = -5; offset <= 4; offset++) begin
        for (int rise = 0; rise <= 1; rise++) begin
          job_t job;
          int unsigned shape[$];
          if (offset == 0) continue;
          job.mode = 3;
          job.window = width;
          job.nbins = 24;
          job.killed = 1'b0;
          job.real_bins = 24;
          for (int l = 0; l < LV; l++) job.thresh[l] = 0;
          for (int k = 0; k < 24; k++) shape.push_back(10);
          shape[12] = 100;
          shape[12+offset] = 100 + rise;
          run_job(job, job_number, shape);
          job_number++;
        end
      end
    end
    // peaks on the first and last bins, and a plateau across a job boundary
    for (int width = 1; width <= 8; width++) begin
      job_t job;
      int unsigned shape[$];
      job.mode = 3;
      job.window = width;
      job.nbins = 9;
      job.killed = 1'b0;
      job.real_bins = 9;
      for (int l = 0; l < LV; l++) job.thresh[l] = 5;
      for (int k = 0; k < 9; k++) shape.push_back((k == 0 || k == 8) ? 50 : 7);
      run_job(job, job_number, shape);
      job_number++;
      shape.delete();
      for (int k = 0; k < 9; k++) shape.push_back(50);
      run_job(job, job_number, shape);
      job_number++;
    end
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "datapath_sum";
    term_valid = 1'b0;
    term_slot = 1'b0;
    term_bin = '0;
    term_last = 1'b0;
    term_nodata = 1'b0;
    term_data = '0;
    slot_thresh = '0;
    slot_window = '0;
    errors = 0;
    cycle = 0;
    jobs_out = 0;
    items_out = 0;
    job_number = 0;
    gap_percent = 0;
    if (!$value$plusargs("JOBS=%d", seed_jobs)) seed_jobs = 600;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    edge_jobs();

    for (int n = 0; n < int'(seed_jobs); n++) begin
      job_t job;
      gap_percent = (n % 3 == 0) ? 0 : $urandom_range(40);
      job = random_job($urandom_range(2));
      run_job(job, job_number, empty_shape);
      job_number++;
      // a pause long enough for the last bins to settle on their own
      if ($urandom_range(9) == 0) repeat ($urandom_range(20)) idle_cycle();
    end

    while (jobs_out < job_number) idle_cycle();
    repeat (20) @(posedge clk);

    if (expected_hsum.size() != 0 || expected_peak.size() != 0) begin
      $error("%0d hsum and %0d peak items never came out", expected_hsum.size(),
             expected_peak.size());
      errors++;
    end
    $display("sum tb: %0d jobs, %0d items, hits per level %0d %0d %0d %0d %0d, jobs per W 1-8: %0d %0d %0d %0d %0d %0d %0d %0d", job_number,
             items_out, hits[0], hits[1], hits[2], hits[3], (LV > 4) ? hits[LV-1] : 0,
             window_jobs[1], window_jobs[2], window_jobs[3], window_jobs[4], window_jobs[5],
             window_jobs[6], window_jobs[7], window_jobs[8]);
    if (errors != 0) $fatal(1, "sum tb: %0d errors", errors);
    $display("TEST %0s PASS", test_name);
    $finish;
  end

endmodule

// abort swept across the completion write, included by rsy_queue_tests.svh

localparam int unsigned COMPLETION_SWEEP = 12;
// the abort reaches the job's status two cycles after its PREADY cycle, and the status is
// taken one cycle before the completion's first AWVALID
localparam int unsigned STATUS_MARGIN = 3;
// record responses of the aborted queue are held this long, so that every record of the job
// is written well ahead of the sweep window
localparam int unsigned RECORD_B_DELAY = 40;
localparam int unsigned SWEPT_QUEUE = 1;
localparam int unsigned BYSTANDER_QUEUE = 0;

int completion_queue = -1;
longint unsigned completion_slot = 0;
longint unsigned completion_offer = 0;
longint unsigned completion_abort_ready = 0;
longint unsigned record_bursts_done = 0;
bit record_stretch_missed = 0;
longint unsigned record_bursts[longint unsigned];
longint unsigned completion_host_state;

// calibration run
longint calibrated_dispatch;
longint calibrated_records_done;
longint calibrated_offer;
int unsigned calibrated_words[16];
int unsigned calibrated_bystander[16];

// first completion offer of the swept job, and the PREADY cycle of its queue's abort write
always @(posedge clk) begin
  if (completion_queue >= 0 && !in_reset) begin
    if (completion_offer == 0 && axi_awvalid === 1'b1 && axi_awid == completion_queue
        && axi_awaddr == completion_slot)
      completion_offer = cycles;
    if (completion_abort_ready == 0 && host_if.psel === 1'b1 && host_if.penable === 1'b1
        && host_if.pready === 1'b1 && host_if.pwrite === 1'b1
        && host_if.paddr == queue_register(completion_queue, RSY_QR_CTRL)
        && host_if.pwdata[RSY_QC_ABORT] === 1'b1)
      completion_abort_ready = cycles;
  end
end

// a response is queued on the edge of its last W beat and cannot be offered on that edge,
// so it is moved out on the next falling edge
always @(negedge clk) begin
  if (completion_queue >= 0 && !in_reset) begin
    foreach (u_hbm.responses[i]) begin
      if (u_hbm.responses[i].id == completion_queue
          && !in_desc_ring(completion_queue, u_hbm.responses[i].address)
          && !record_bursts.exists(u_hbm.responses[i].address)) begin
        if (u_hbm.b_current == i) record_stretch_missed = 1;
        else u_hbm.responses[i].ready_cycle = u_hbm.cycle + RECORD_B_DELAY;
        record_bursts[u_hbm.responses[i].address] = cycles;
        record_bursts_done = cycles;
      end
    end
  end
end

task automatic start_completion_trial();
  start_trial();
  host.random.state = completion_host_state;
  completion_offer = 0;
  completion_abort_ready = 0;
  record_bursts.delete();
  record_bursts_done = 0;
  record_stretch_missed = 0;
endtask

// the swept queue's job issues first, so the other queue's records are written around its
// completion
task automatic post_completion_jobs(output rsy_job job, output rsy_job bystander);
  host.setup_queue(SWEPT_QUEUE, 4, 12, 4096, 1024);
  host.setup_queue(BYSTANDER_QUEUE, 4, 12, 4096, 1024);
  completion_slot = host.queues[SWEPT_QUEUE].desc_base;
  job = make_job(SWEPT_QUEUE, 16 * BINS_PER_BEAT, RAMP);
  bystander = make_job(BYSTANDER_QUEUE, 64 * BINS_PER_BEAT, ORDINARY);
  host.post(job);
  host.enable(SWEPT_QUEUE);
  while (dispatch_count(SWEPT_QUEUE) == 0) @(posedge clk);
  host.post(bystander);
  host.enable(BYSTANDER_QUEUE);
endtask

function automatic longint swept_dispatch();
  int index = first_dispatch(SWEPT_QUEUE, 0);
  return index < 0 ? 0 : trial_time(dispatches[index].cycle);
endfunction

// offset is the PREADY cycle from the calibrated offer, margin the trial's own offer from the
// PREADY cycle
task automatic completion_abort_trial(longint write_at, output longint offset,
                                      output longint margin, output bit aborted);
  rsy_job job;
  rsy_job bystander;
  rsy_job follower;
  longint unsigned abort_cycle;
  longint unsigned done_cycle;
  longint unsigned limit;
  int unsigned responses;
  int unsigned reads_before;
  bit [31:0] value;
  bit done;
  string what;

  start_completion_trial();
  responses = u_hbm.completion_responses[SWEPT_QUEUE];
  post_completion_jobs(job, bystander);
  while (trial_time(cycles) < write_at) @(posedge clk);
  abort_queue(SWEPT_QUEUE, abort_cycle);
  // the write returns on its PREADY edge, which the monitor may not have seen yet
  @(negedge clk);
  aborted = 0;
  margin = 0;
  if (completion_abort_ready == 0) begin
    fail($sformatf("%0s: no PREADY seen for the QCTRL abort write", test_name));
    offset = -1000;
    return;
  end
  offset = trial_time(completion_abort_ready) - longint'(calibrated_offer);
  what = $sformatf("PREADY %0d from the calibrated offer", offset);

  // the run up to the abort is the calibration's
  require(swept_dispatch() == calibrated_dispatch,
          $sformatf("%0s: dispatch at trial cycle %0d, calibrated at %0d", what, swept_dispatch(),
                    calibrated_dispatch));
  require(!record_stretch_missed && trial_time(record_bursts_done) == calibrated_records_done,
          $sformatf("%0s: last record burst at trial cycle %0d, calibrated at %0d", what,
                    trial_time(record_bursts_done), calibrated_records_done));

  // abort done once the job has left its slot
  limit = cycles + 5000;
  done = 0;
  while (!done && cycles < limit) begin
    read_status(SWEPT_QUEUE, value);
    if (value[RSY_QS_ABORT_DONE]) begin
      done = 1;
      require(!value[RSY_QS_BUSY] && value[RSY_QS_IDLE],
              $sformatf("%0s: QSTATUS 0x%0h at abort done", what, value));
      require(u_hbm.completion_responses[SWEPT_QUEUE] > responses,
              $sformatf("%0s: ABORT_DONE read with the completion response outstanding", what));
    end
  end
  require(done, $sformatf("%0s: no ABORT_DONE within 5000 cycles", what));
  done_cycle = cycles;
  host.apb.read_ok(queue_register(SWEPT_QUEUE, RSY_QR_IRQ_STATUS), value);
  require(value[RSY_QI_ABORT_DONE], $sformatf("%0s: IRQ_STATUS 0x%0h at abort done", what, value));
  host.apb.write_ok(queue_register(SWEPT_QUEUE, RSY_QR_IRQ_STATUS), 1 << RSY_QI_ABORT_DONE);
  host.apb.read_expect(queue_register(SWEPT_QUEUE, RSY_QR_DESC_HEAD), 1,
                       {what, ": DESC_HEAD at abort done"});
  require(completion_writes[SWEPT_QUEUE].size() == 1,
          $sformatf("%0s: %0d completion writes for one job", what,
                    completion_writes[SWEPT_QUEUE].size()));

  // the outcome follows from the trial's own offer
  if (completion_offer == 0) begin
    fail($sformatf("%0s: the job's completion was never offered on AW", what));
    return;
  end
  margin = longint'(completion_offer) - longint'(completion_abort_ready);
  aborted = margin >= longint'(STATUS_MARGIN);
  if (aborted) expect_outcome(job, RSY_ST_ABORTED);
  serve(SWEPT_QUEUE);
  require(job.done, $sformatf("%0s: the job was not settled", what));
  for (int i = 0; i < 16; i++) begin
    if (aborted && i == RSY_CW_STATUS)
      require(job.completion[i] == (32'h8000_0000 | RSY_ST_ABORTED),
              $sformatf("%0s: completion word 0 is 0x%08h, ABORTED required", what,
                        job.completion[i]));
    else if (aborted && i == RSY_CW_CHARGE)
      require(job.completion[i] <= calibrated_words[i],
              $sformatf("%0s: charge %0d, the calibration charged %0d", what, job.completion[i],
                        calibrated_words[i]));
    else
      require(job.completion[i] == calibrated_words[i],
              $sformatf("%0s: completion word %0d is 0x%08h, the calibration wrote 0x%08h", what,
                        i, job.completion[i], calibrated_words[i]));
  end
  if (!aborted)
    require(trial_time(completion_offer) == longint'(calibrated_offer),
            $sformatf("%0s: completion offered at trial cycle %0d, calibrated at %0d", what,
                      trial_time(completion_offer), calibrated_offer));
  no_writes_since(SWEPT_QUEUE, done_cycle, "after abort done");

  // enabling clears abort done, and the next descriptor runs from the following slot
  reads_before = desc_reads[SWEPT_QUEUE].size();
  reenable(SWEPT_QUEUE);
  read_status(SWEPT_QUEUE, value);
  require(!value[RSY_QS_ABORT_DONE], $sformatf("%0s: QSTATUS 0x%0h after re-enable", what, value));
  follower = make_job(SWEPT_QUEUE, 16 * BINS_PER_BEAT, ORDINARY);
  host.post(follower);
  serve_until_done();
  require(desc_reads[SWEPT_QUEUE].size() > reads_before
          && desc_reads[SWEPT_QUEUE][reads_before] == completion_slot + RSY_DESC_BYTES,
          $sformatf("%0s: first descriptor read after re-enable not at slot 1", what));
  require(follower.done && (follower.completion[RSY_CW_STATUS] & 7) == RSY_ST_OK,
          $sformatf("%0s: the job after re-enable ended with status %0d", what,
                    follower.completion[RSY_CW_STATUS] & 7));

  // the other queue's job is the calibration's, apart from its charge
  require(bystander.done, $sformatf("%0s: the other queue's job did not complete", what));
  for (int i = 0; i < 16; i++)
    if (i != RSY_CW_CHARGE)
      require(bystander.completion[i] == calibrated_bystander[i],
              $sformatf("%0s: queue %0d completion word %0d is 0x%08h, the calibration wrote 0x%08h",
                        what, BYSTANDER_QUEUE, i, bystander.completion[i],
                        calibrated_bystander[i]));
  close_trial(what);
endtask

// outcomes by the PREADY cycle's offset from the trial's own offer
int unsigned sweep_aborted = 0;
int unsigned sweep_kept = 0;
longint sweep_last_aborted = -1000;
longint sweep_first_kept = 1000;
bit sweep_seen[longint];

function automatic void tally_outcome(longint offset, longint margin, bit aborted);
  sweep_seen[offset] = 1;
  if (aborted) begin
    sweep_aborted++;
    if (-margin > sweep_last_aborted) sweep_last_aborted = -margin;
  end else begin
    sweep_kept++;
    if (-margin < sweep_first_kept) sweep_first_kept = -margin;
  end
  $display("%0s: PREADY %0d from the calibrated offer, %0d from the trial's, %0s", test_name,
           offset, -margin, aborted ? "ABORTED" : "unchanged");
endfunction

task automatic test_abort_at_completion();
  rsy_job job;
  rsy_job bystander;
  longint unsigned limit;
  longint offset;
  longint margin;
  longint latency;
  bit aborted;
  begin_queue_test(400000);
  u_hbm.set_quick();
  completion_queue = SWEPT_QUEUE;

  // spectra are made once, so that every trial allocates the same addresses and draws the
  // same tags
  void'(make_job(SWEPT_QUEUE, 16 * BINS_PER_BEAT, RAMP));
  void'(make_job(SWEPT_QUEUE, 16 * BINS_PER_BEAT, ORDINARY));
  void'(make_job(BYSTANDER_QUEUE, 64 * BINS_PER_BEAT, ORDINARY));
  trial_memory_state = u_hbm.random.state;
  trial_next_address = host.next_address;
  completion_host_state = host.random.state;

  // calibration without an abort, with no APB access until the sweep window has passed
  start_completion_trial();
  post_completion_jobs(job, bystander);
  limit = cycles + 50000;
  while ((completion_offer == 0 || cycles < completion_offer + 2 * COMPLETION_SWEEP)
         && cycles < limit)
    @(posedge clk);
  require(completion_offer != 0, "calibration: the job's completion was never offered");
  calibrated_dispatch = swept_dispatch();
  calibrated_records_done = trial_time(record_bursts_done);
  calibrated_offer = trial_time(completion_offer);
  serve_until_done();
  require(job.done && bystander.done && job.completion[RSY_CW_STATUS] == 32'h8000_0000
          && bystander.completion[RSY_CW_STATUS] == 32'h8000_0000, "calibration run not clean");
  require(job.accepted.size() > 0 && job.accepted[job.accepted.size()-1].bin == job.nbins - 1,
          "the swept job's last record is not of its last bin");
  require(!record_stretch_missed && record_bursts_done != 0
          && calibrated_records_done + COMPLETION_SWEEP + 4 <= calibrated_offer,
          $sformatf("calibration: last record burst at %0d, too close to the offer at %0d",
                    calibrated_records_done, calibrated_offer));
  foreach (calibrated_words[i]) begin
    calibrated_words[i] = job.completion[i];
    calibrated_bystander[i] = bystander.completion[i];
  end
  close_trial("calibration");
  $display("%0s: calibration dispatched at %0d, wrote its last records at %0d, offered the completion at %0d",
           test_name, calibrated_dispatch, calibrated_records_done, calibrated_offer);

  // one trial finds the write's latency, then the sweep steps PREADY by one cycle
  completion_abort_trial(longint'(calibrated_offer), offset, margin, aborted);
  latency = offset;
  tally_outcome(offset, margin, aborted);
  for (longint step = -longint'(COMPLETION_SWEEP); step <= longint'(COMPLETION_SWEEP); step++) begin
    if (step == latency) continue;
    completion_abort_trial(longint'(calibrated_offer) + step - latency, offset, margin, aborted);
    if (offset != step)
      fail($sformatf("PREADY %0d cycles from the calibrated offer, %0d intended", offset, step));
    tally_outcome(offset, margin, aborted);
  end

  for (longint step = -longint'(COMPLETION_SWEEP); step <= longint'(COMPLETION_SWEEP); step++)
    require(sweep_seen.exists(step),
            $sformatf("no trial with PREADY %0d cycles from the calibrated offer", step));
  require(sweep_aborted > 0, "no trial ended ABORTED");
  require(sweep_kept > 0, "no trial completed as without the abort");
  $display("%0s: %0d trials, %0d ABORTED with PREADY up to %0d cycles from the offer, %0d unchanged from %0d",
           test_name, sweep_aborted + sweep_kept, sweep_aborted, sweep_last_aborted, sweep_kept,
           sweep_first_kept);
  $display("ABORT_BOUNDARY %0s %0d %0d", build_name, sweep_last_aborted, sweep_first_kept);
  completion_queue = -1;
endtask

task automatic run_abort_test(string name, output bit found);
  found = 1;
  case (name)
    "abort_at_completion": test_abort_at_completion();
    default: found = 0;
  endcase
endtask

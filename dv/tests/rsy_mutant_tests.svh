// tests added for faults that the other lists let through, included in the body of rsy_tb

// An invalid descriptor reserves no candidate space, so the job behind it in the same queue is
// dispatched into the free slot while the invalid job's completion write is still held.
task automatic test_invalid_reserves_nothing();
  localparam int unsigned HOLD_CYCLES = 6000;
  int unsigned thresh[];
  int unsigned power[];
  rsy_job invalid_job;
  rsy_job job;
  longint unsigned deadline;
  int unsigned queue_dispatches = 0;
  int unsigned aw_ready_percent = u_hbm.aw_ready_percent;

  start_queue(0, 10, 64);
  u_hbm.aw_ready_percent = 0;

  noisy_pulsar(16 * BINS_PER_BEAT, power);
  noise_thresholds(3, thresh);
  invalid_job = host.new_job(0, host.new_spectrum(power), 4, thresh);
  invalid_job.window = 0;
  job = host.new_job(0, host.new_spectrum(power), 4, thresh);
  host.post(invalid_job);
  host.post(job);
  require(!invalid_job.valid && job.valid, "descriptor validity in the model");

  // no write is accepted while the hold lasts
  deadline = cycles + HOLD_CYCLES;
  while (cycles < deadline && queue_dispatches < 2) begin
    @(negedge clk);
    if (u_dut.sched_disp_valid === 1'b1 && u_dut.sched_disp_queue == 0) queue_dispatches++;
  end
  require(queue_dispatches == 2, $sformatf(
          "%0d dispatches of queue 0 in %0d cycles with the invalid job's completion held, expected 2",
          queue_dispatches,
          HOLD_CYCLES
          ));
  require(u_hbm.completion_responses[0] == 0, "a completion was written during the hold");

  u_hbm.aw_ready_percent = aw_ready_percent;
  run_jobs();
  closing_checks();
endtask

task automatic run_mutant_test(string name, output bit found);
  found = 1;
  case (name)
    "invalid_reserves_nothing": test_invalid_reserves_nothing();
    default: found = 0;
  endcase
endtask

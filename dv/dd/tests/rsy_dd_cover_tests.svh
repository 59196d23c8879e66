// tests for cover points that the other tests reach only by chance, included in the body of
// rsy_dd_tb

// PREADY cycle of every write of 1 to CTRL.ABORT
longint unsigned cover_abort_writes[$];

always @(posedge clk) begin
  if (host_if.psel && host_if.penable && host_if.pready && host_if.pwrite &&
      {host_if.paddr[15:2], 2'b00} == RSY_DD_REG_CTRL && host_if.pwdata[RSY_DD_CTRL_ABORT])
    cover_abort_writes.push_back(cycles);
end

// an ABORT written after a job's completion AW was offered and before its B: the job keeps its
// own status, ABORT_DONE follows the B, and the next job runs exactly
task automatic test_abort_record();
  int unsigned rounds = 4;
  int unsigned late_b = 0;
  busy_memory();
  u_hbm.set_b_latency(600);
  host.setup_ring(3);

  for (int unsigned round = 0; round < rounds; round++) begin
    rsy_dd_job job;
    longint unsigned p;
    bit [31:0] value;
    int unsigned polls = 0;

    job = random_job($sformatf("aborted at its record, round %0d", round),
                     shape(C_MIN + round % 2, round % 2, 1 + round % LOG2R, BEAT_SAMPLES,
                           round % 2, round));
    host.post_descriptor(job);
    host.enable(1);
    while (!job.record_offered) @(posedge clk);
    begin
      int unsigned seen = cover_abort_writes.size();
      host.write_ok(RSY_DD_REG_CTRL, 1 << RSY_DD_CTRL_ABORT);
      // the monitor above runs in the same time step as the write's end
      #1;
      require(cover_abort_writes.size() == seen + 1, "the ABORT write was not seen");
    end
    p = cover_abort_writes[$];
    require(job.record_offer <= p + 2, $sformatf(
            "record AW first offered in cycle %0d, after P + 2 (P %0d)", job.record_offer, p));

    // the record was offered in time, so the job keeps the status of its model
    do begin
      host.read_ok(RSY_DD_REG_STATUS, value);
      polls++;
    end while (!value[RSY_DD_STS_ABORT_DONE] && polls < 2000);
    require(value[RSY_DD_STS_ABORT_DONE] && value[RSY_DD_STS_IDLE] && !value[RSY_DD_STS_BUSY],
            $sformatf("STATUS 0x%02h after the abort of round %0d", value, round));
    require(job.record_done, "ABORT_DONE before the record's B");
    if (job.record_b > p + 1) late_b++;
    host.read_expect(RSY_DD_REG_CTRL, 0, "CTRL after the abort");
    host.wait_completion(job);
    require(job.status == job.model.status, $sformatf(
            "round %0d: status %0d, expected %0d", round, job.status, job.model.status));
    progress($sformatf("round %0d: record offered %0d, P %0d, B %0d", round, job.record_offer, p,
                       job.record_b));
  end

  // the abort must have met at least one record with its B still to come
  require(late_b > 0, "every record's B came before the abort reached the engine");
  $display("%0s: %0d of %0d records answered after P + 1", test_name, late_b, rounds);

  host.enable(1);
  begin
    rsy_dd_job after;
    after = random_job("after the aborts", shape(C_MIN + 1, 1, LOG2R, 2 * BEAT_SAMPLES, 0, 2));
    host.post_descriptor(after);
    host.wait_completion(after);
    require(after.status == RSY_DD_ST_OK, "the job after the aborts did not complete OK");
  end
  finish_jobs();
endtask

task automatic run_cover_tests(input string name, output bit handled);
  handled = 1;
  case (name)
    "abort_record": test_abort_record();
    default: handled = 0;
  endcase
endtask

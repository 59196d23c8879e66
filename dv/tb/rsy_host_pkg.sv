package rsy_host_pkg;
  import rsy_tb_pkg::*;
  import rsy_ref_pkg::*;

  localparam bit [31:0] POISON = 32'hdeadbeef;

  function automatic bit [15:0] queue_register(int unsigned queue, bit [6:0] offset);
    return RSY_REG_QBASE + RSY_REG_QSTRIDE * queue + offset;
  endfunction

  class rsy_apb_driver;
    virtual rsy_host_if vif;
    bit busy = 0;
    bit expect_one_wait = 1;
    bit [3:0] write_strobes = 4'hf;
    bit [2:0] protection = 3'b000;
    int unsigned timeout_cycles = 200;
    int unsigned last_waits;
    longint unsigned accesses = 0;

    function new(virtual rsy_host_if vif);
      this.vif = vif;
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    // call right after a clock edge, the access starts at the next one
    task access (bit write, bit [15:0] address, bit [31:0] wdata, output bit [31:0] rdata,
                 output bit slverr);
      while (busy) @(posedge vif.clk);
      busy = 1;
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= write;
      vif.paddr <= address;
      vif.pwdata <= wdata;
      vif.pstrb <= write ? write_strobes : 4'h0;
      vif.pprot <= protection;
      @(posedge vif.clk);
      vif.penable <= 1;
      last_waits = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        last_waits++;
        if (last_waits > timeout_cycles) begin
          fail($sformatf(
               "apb: no PREADY for %0s 0x%04h after %0d cycles",
               write ? "write" : "read",
               address,
               last_waits
               ));
          break;
        end
      end
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      if (expect_one_wait && last_waits != 1)
        fail($sformatf(
             "apb: %0s 0x%04h took %0d wait states", write ? "write" : "read", address, last_waits
             ));
      if ($isunknown(vif.pslverr) || (!write && $isunknown(vif.prdata)))
        fail($sformatf("apb: unknown PRDATA or PSLVERR at 0x%04h", address));
      vif.psel <= 0;
      vif.penable <= 0;
      accesses++;
      busy = 0;
    endtask

    task read(bit [15:0] address, output bit [31:0] data, output bit slverr);
      access (0, address, 0, data, slverr);
    endtask

    task write(bit [15:0] address, bit [31:0] data, output bit slverr);
      bit [31:0] unused;
      access (1, address, data, unused, slverr);
    endtask

    task read_ok(bit [15:0] address, output bit [31:0] data);
      bit slverr;
      read(address, data, slverr);
      if (slverr) fail($sformatf("apb: read 0x%04h returned PSLVERR", address));
    endtask

    task write_ok(bit [15:0] address, bit [31:0] data);
      bit slverr;
      write(address, data, slverr);
      if (slverr) fail($sformatf("apb: write 0x%04h = 0x%08h returned PSLVERR", address, data));
    endtask

    task read_expect(bit [15:0] address, bit [31:0] expected, string what);
      bit [31:0] data;
      read_ok(address, data);
      if (data !== expected)
        fail($sformatf("%0s: 0x%04h reads 0x%08h, expected 0x%08h", what, address, data, expected));
    endtask
  endclass

  class rsy_spectrum;
    longint unsigned address;
    int unsigned power[];
    int unsigned sums[][];
    bit have_sums = 0;

    function void compute(rsy_ref_model model);
      if (!have_sums) begin
        model.all_sums(power, sums);
        have_sums = 1;
      end
    endfunction
  endclass

  class rsy_job;
    int unsigned queue;
    rsy_spectrum spectrum;
    longint unsigned spectrum_address;
    int unsigned nbins;
    int unsigned window = 1;
    int unsigned beam;
    int unsigned dm;
    int unsigned tag;
    int unsigned thresh[];
    bit check_charge = 0;
    int unsigned expected_charge = 0;
    bit keep_records = 0;
    bit [7:0] allowed_status = 1 << RSY_ST_OK;
    int unsigned status;

    // expected, filled when the job is posted
    int unsigned quota;
    bit valid;
    rsy_ref_cand_t candidates[$];
    rsy_ref_cand_t accepted[$];
    int unsigned dropped;
    bit [15:0] pointer;

    // seen
    bit done = 0;
    int unsigned completion[16];
    rsy_ref_cand_t observed[$];
  endclass

  class rsy_queue_state;
    bit configured = 0;
    longint unsigned desc_base;
    int unsigned desc_size_log2;
    longint unsigned cand_base;
    int unsigned cand_size_log2;
    int unsigned quantum;
    int unsigned quota;
    bit [15:0] desc_tail = 0;
    bit [15:0] desc_head = 0;
    bit [31:0] cand_head = 0;
    bit [31:0] cand_tail = 0;
    rsy_job pending[$];
    int unsigned jobs = 0;
    int unsigned records = 0;
    int unsigned drop_spectrum = 0;
    longint unsigned bin_count = 0;
    int unsigned read_errors = 0;
    int unsigned write_errors = 0;
  endclass

  class rsy_host;
    rsy_apb_driver apb;
    rsy_mem memory;
    rsy_ref_model model;
    rsy_queue_state queues[RSY_QUEUES];
    rsy_job completed[$];
    bit use_irq = 0;
    int unsigned poll_cycles = 64;
    longint unsigned next_address = 64'h12_3400_0000;
    int unsigned jobs_checked = 0;
    longint unsigned records_checked = 0;
    int unsigned verbose = 0;
    rsy_rand random;
    // credit stalls of the issue stage, filled by the testbench from the counter event net
    bit stalls_observed = 0;
    int unsigned issue_stalls[bit [63:0]];
    longint unsigned credit_stalls = 0;

    function new(virtual rsy_host_if vif, int unsigned seed);
      apb = new(vif);
      random = new(seed, 3);
      memory = shared_memory();
      model = new(RSY_H);
      foreach (queues[q]) queues[q] = new();
    endfunction

    // host memory is handed out upwards with an unmapped page between blocks
    function longint unsigned allocate(longint unsigned bytes, longint unsigned align = 4096,
                                       longint unsigned offset = 0);
      longint unsigned address = ((next_address + align - 1) / align) * align + offset;
      next_address = address + bytes + 4096;
      return address;
    endfunction

    function rsy_spectrum new_spectrum(ref int unsigned power[], input longint unsigned offset = 0);
      rsy_spectrum spectrum = new();
      spectrum.power   = power;
      spectrum.address = allocate(2 * power.size(), 4096, offset);
      memory.write_spectrum(spectrum.address, spectrum.power);
      memory.add_region(spectrum.address, 2 * power.size(), REGION_SPECTRUM);
      return spectrum;
    endfunction

    function rsy_job new_job(int unsigned queue, rsy_spectrum spectrum, int unsigned window,
                             int unsigned thresh[]);
      rsy_job job = new();
      job.queue = queue;
      job.spectrum = spectrum;
      job.spectrum_address = spectrum.address;
      job.nbins = spectrum.power.size();
      job.window = window;
      job.thresh = thresh;
      job.beam = random.next() & 16'hffff;
      job.dm = random.next() & 16'hffff;
      job.tag = random.next();
      return job;
    endfunction

    // the charge is exactly the credit stalls of the job's bins, zero for an invalid
    // descriptor, and at most those stalls for a job ended early
    function void check_charge(rsy_job job, int unsigned status, int unsigned charge);
      bit [63:0] key = {32'(job.queue), 32'(job.tag)};
      string what = $sformatf("queue %0d job %0d (tag 0x%08h)", job.queue, job.pointer, job.tag);
      if (job.check_charge && charge != job.expected_charge)
        fail($sformatf("%0s: charge %0d, expected %0d", what, charge, job.expected_charge));
      if (status == RSY_ST_INVALID) begin
        if (charge != 0) fail($sformatf("%0s: invalid descriptor charged %0d cycles", what, charge));
        return;
      end
      if (!stalls_observed) return;
      if (!issue_stalls.exists(key)) begin
        fail($sformatf("%0s: completed without passing the issue stage", what));
        return;
      end
      if (status == RSY_ST_READ_ERROR || status == RSY_ST_ABORTED) begin
        if (charge > issue_stalls[key])
          fail($sformatf("%0s: charge %0d after a cut, only %0d credit stalls at issue", what,
                         charge, issue_stalls[key]));
      end else if (charge != issue_stalls[key]) begin
        fail($sformatf("%0s: charge %0d, the issue stage stalled %0d cycles for credit", what,
                       charge, issue_stalls[key]));
      end
      issue_stalls.delete(key);
    endfunction

    task check_stall_credit();
      bit [31:0] low;
      bit [31:0] high;
      if (!stalls_observed) return;
      apb.read_ok(RSY_REG_STALL_CREDIT_LO, low);
      apb.read_ok(RSY_REG_STALL_CREDIT_HI, high);
      if ({high, low} != credit_stalls)
        fail($sformatf("STALL_CREDIT %0d, %0d credit stalls seen at issue", {high, low},
                       credit_stalls));
    endtask

    task idle(int unsigned cycles);
      repeat (cycles) @(posedge apb.vif.clk);
    endtask

    task setup_queue(int unsigned queue, int unsigned desc_size_log2, int unsigned cand_size_log2,
                     int unsigned quantum, int unsigned quota, longint unsigned cand_offset = 0);
      rsy_queue_state  state = queues[queue];
      longint unsigned ring_bytes = RSY_REC_BYTES * (64'd1 << cand_size_log2);
      if (state.configured) begin
        memory.remove_regions(REGION_DESC, state.desc_base);
        memory.remove_regions(REGION_CAND, state.cand_base);
      end
      state.configured = 1;
      state.desc_size_log2 = desc_size_log2;
      state.cand_size_log2 = cand_size_log2;
      state.desc_base = allocate(RSY_DESC_BYTES * (1 << desc_size_log2));
      state.cand_base = allocate(ring_bytes, 4096, cand_offset);
      state.quantum = quantum;
      state.quota = quota;
      state.desc_tail = 0;
      state.desc_head = 0;
      state.cand_head = 0;
      state.cand_tail = 0;
      state.pending.delete();
      state.jobs = 0;
      state.records = 0;
      state.drop_spectrum = 0;
      state.read_errors = 0;
      state.write_errors = 0;
      state.bin_count = 0;
      memory.add_region(state.desc_base, RSY_DESC_BYTES * (1 << desc_size_log2), REGION_DESC,
                        queue);
      memory.add_region(state.cand_base, ring_bytes, REGION_CAND, queue);
      memory.fill_lines(state.desc_base, RSY_DESC_BYTES * (1 << desc_size_log2), POISON);
      memory.fill_lines(state.cand_base, ring_bytes, POISON);

      apb.write_ok(queue_register(queue, RSY_QR_DESC_BASE_LO), state.desc_base[31:0]);
      apb.write_ok(queue_register(queue, RSY_QR_DESC_BASE_HI), state.desc_base[39:32]);
      apb.write_ok(queue_register(queue, RSY_QR_DESC_SIZE), desc_size_log2);
      apb.write_ok(queue_register(queue, RSY_QR_CAND_BASE_LO), state.cand_base[31:0]);
      apb.write_ok(queue_register(queue, RSY_QR_CAND_BASE_HI), state.cand_base[39:32]);
      apb.write_ok(queue_register(queue, RSY_QR_CAND_SIZE), cand_size_log2);
      apb.write_ok(queue_register(queue, RSY_QR_QUANTUM), quantum);
      apb.write_ok(queue_register(queue, RSY_QR_QUOTA_SPECTRUM), quota);
      apb.write_ok(queue_register(queue, RSY_QR_IRQ_ENABLE), 32'h3);
    endtask

    task set_quota(int unsigned queue, int unsigned quota);
      queues[queue].quota = quota;
      apb.write_ok(queue_register(queue, RSY_QR_QUOTA_SPECTRUM), quota);
    endtask

    // forget every queue after a reset of the block
    function void forget_queues();
      foreach (queues[q]) begin
        if (queues[q].configured) begin
          memory.remove_regions(REGION_DESC, queues[q].desc_base);
          memory.remove_regions(REGION_CAND, queues[q].cand_base);
        end
        queues[q] = new();
      end
      completed.delete();
    endfunction

    task enable(int unsigned queue, bit on = 1);
      apb.write_ok(queue_register(queue, RSY_QR_CTRL), on);
    endtask

    // fills in the expected outcome from the model and writes the descriptor
    task post(rsy_job job, bit doorbell = 1);
      rsy_queue_state state = queues[job.queue];
      int unsigned words[16];
      longint unsigned slot;

      job.quota = state.quota;
      job.valid = model.descriptor_valid(job.spectrum_address, job.nbins, job.window, job.quota,
                                         state.cand_size_log2);
      job.candidates.delete();
      job.accepted.delete();
      job.dropped = 0;
      if (job.valid) begin
        job.spectrum.compute(model);
        model.candidates(job.spectrum.sums, job.thresh, job.window, job.candidates);
        model.apply_spectrum_quota(job.candidates, job.quota, job.accepted, job.dropped);
      end

      while (16'(state.desc_tail - state.desc_head) >= (1 << state.desc_size_log2)) service_once();

      job.pointer = state.desc_tail;
      slot = state.desc_base + RSY_DESC_BYTES * (state.desc_tail % (1 << state.desc_size_log2));
      model.descriptor_words(job.spectrum_address, job.nbins, job.window, job.beam, job.dm, job.tag,
                             job.thresh, words);
      foreach (words[i]) memory.write32(slot + 4 * i, words[i]);
      state.desc_tail++;
      state.pending.push_back(job);
      if (doorbell) ring(job.queue);
    endtask

    task ring(int unsigned queue);
      apb.write_ok(queue_register(queue, RSY_QR_DESC_TAIL), queues[queue].desc_tail);
    endtask

    function bit all_done();
      foreach (queues[q]) if (queues[q].pending.size() > 0) return 0;
      return 1;
    endfunction

    function void check_completion(rsy_job job, longint unsigned slot);
      rsy_queue_state state = queues[job.queue];
      int unsigned expected[16];
      int unsigned status;
      int unsigned records;
      int unsigned dropped;
      int unsigned job_bins;
      bit killed;
      bit [31:0] seen;

      foreach (job.completion[i]) job.completion[i] = memory.read32(slot + 4 * i);
      status = job.completion[RSY_CW_STATUS] & 7;
      if (!job.valid) job.allowed_status = 1 << RSY_ST_INVALID;
      if (!job.allowed_status[status]) begin
        fail($sformatf(
             "queue %0d job %0d (tag 0x%08h) ended with status %0d, allowed mask 0x%0h",
             job.queue,
             job.pointer,
             job.tag,
             status,
             job.allowed_status
             ));
        status = job.valid ? RSY_ST_OK : RSY_ST_INVALID;
      end

      // a job ended early has written a prefix of its records
      killed   = status == RSY_ST_READ_ERROR || status == RSY_ST_ABORTED;
      records  = job.accepted.size();
      dropped  = job.dropped;
      job_bins = job.valid ? job.nbins : 0;
      if (killed) begin
        if (job.completion[RSY_CW_RECORDS] > records)
          fail($sformatf(
               "queue %0d job %0d: %0d records from a job ended early, at most %0d",
               job.queue,
               job.pointer,
               job.completion[RSY_CW_RECORDS],
               records
               ));
        else records = job.completion[RSY_CW_RECORDS];
        if (job.completion[RSY_CW_DROP_SPECTRUM] > dropped)
          fail($sformatf(
               "queue %0d job %0d: %0d drops from a job ended early, at most %0d",
               job.queue,
               job.pointer,
               job.completion[RSY_CW_DROP_SPECTRUM],
               dropped
               ));
        else dropped = job.completion[RSY_CW_DROP_SPECTRUM];
        if (job.completion[RSY_CW_BINS] > job_bins)
          fail($sformatf(
               "queue %0d job %0d: %0d bins from a job ended early, at most %0d",
               job.queue,
               job.pointer,
               job.completion[RSY_CW_BINS],
               job_bins
               ));
        else job_bins = job.completion[RSY_CW_BINS];
      end
      job.status = status;

      model.completion_words(status, job.tag, state.cand_tail, records, dropped, 0, job_bins,
                             job.expected_charge, expected);
      check_charge(job, status, job.completion[RSY_CW_CHARGE]);
      for (int i = 0; i < 16; i++) begin
        if (i == RSY_CW_CHARGE) continue;
        if (job.completion[i] != expected[i])
          fail($sformatf(
               "queue %0d job %0d (tag 0x%08h) completion word %0d is 0x%08h, expected 0x%08h",
               job.queue,
               job.pointer,
               job.tag,
               i,
               job.completion[i],
               expected[i]
               ));
      end

      // records of the job, except those whose write the memory refused
      for (int unsigned r = 0; r < records; r++) begin
        bit [31:0] index = state.cand_tail + r;
        longint unsigned address = state.cand_base + RSY_REC_BYTES
            * (index & ((64'd1 << state.cand_size_log2) - 1));
        int unsigned words[4];
        if (memory.error_resp(memory.write_errors, address, RSY_REC_BYTES) != RSY_RESP_OKAY)
          continue;
        model.record_words(job.queue, job.beam, job.dm, job.accepted[r], words);
        for (int w = 0; w < 4; w++) begin
          seen = memory.read32(address + 4 * w);
          if (seen != words[w])
            fail($sformatf(
                 "queue %0d job %0d record %0d (bin %0d level %0d) word %0d is 0x%08h, not 0x%08h",
                 job.queue,
                 job.pointer,
                 r,
                 job.accepted[r].bin,
                 job.accepted[r].level,
                 w,
                 seen,
                 words[w]
                 ));
        end
        if (job.keep_records) begin
          rsy_ref_cand_t c;
          c.bin   = memory.read32(address) & 32'h7fffff;
          c.sum   = memory.read32(address + 4) & 32'h1fffff;
          c.level = (memory.read32(address + 12) >> 8) & 7;
          job.observed.push_back(c);
        end
        memory.fill(address, RSY_REC_BYTES, POISON);
        records_checked++;
      end

      if (verbose > 0)
        $display(
            "[%0t] host: queue %0d job %0d done, status %0d, %0d records, %0d dropped",
            $time,
            job.queue,
            job.pointer,
            status,
            records,
            dropped
        );
      state.cand_tail += records;
      state.jobs++;
      state.records += records;
      state.drop_spectrum += dropped;
      state.bin_count += job_bins;
      if (status == RSY_ST_READ_ERROR) state.read_errors++;
      job.done = 1;
      jobs_checked++;
    endfunction

    task service_queue(int unsigned queue);
      rsy_queue_state state = queues[queue];
      bit [31:0] head;
      int unsigned advanced;
      if (!state.configured) return;
      apb.read_ok(queue_register(queue, RSY_QR_DESC_HEAD), head);
      advanced = 16'(head[15:0] - state.desc_head);
      if (advanced > state.pending.size()) begin
        fail($sformatf(
             "queue %0d: DESC_HEAD moved from %0d to %0d with %0d jobs posted",
             queue,
             state.desc_head,
             head[15:0],
             state.pending.size()
             ));
        advanced = state.pending.size();
      end
      repeat (advanced) begin
        rsy_job job = state.pending.pop_front();
        longint unsigned slot = state.desc_base
            + RSY_DESC_BYTES * (state.desc_head % (1 << state.desc_size_log2));
        check_completion(job, slot);
        memory.fill_lines(slot, RSY_DESC_BYTES, POISON);
        completed.push_back(job);
        state.desc_head++;
      end
      if (advanced > 0) begin
        state.cand_head = state.cand_tail;
        apb.write_ok(queue_register(queue, RSY_QR_CAND_HEAD), state.cand_head);
      end
    endtask

    // one round of service, by interrupt or by polling DESC_HEAD
    task service_once();
      if (use_irq) begin
        bit [7:0] pending_mask = '0;
        foreach (queues[q]) if (queues[q].configured) pending_mask[q] = 1;
        while ((apb.vif.irq & pending_mask) == 0) @(posedge apb.vif.clk);
        foreach (queues[q]) begin
          if (apb.vif.irq[q] && queues[q].configured) begin
            bit [31:0] status;
            apb.read_ok(queue_register(q, RSY_QR_IRQ_STATUS), status);
            if (status[RSY_QI_ERROR]) fail($sformatf("queue %0d: ERROR interrupt", q));
            apb.write_ok(queue_register(q, RSY_QR_IRQ_STATUS), status);
            service_queue(q);
          end
        end
      end else begin
        idle(poll_cycles);
        foreach (queues[q]) if (queues[q].pending.size() > 0) service_queue(q);
      end
    endtask

    task run_until_done();
      while (!all_done()) service_once();
    endtask

    // register counters and ring contents once everything has completed
    task final_checks();
      bit [31:0] value;
      foreach (queues[q]) begin
        rsy_queue_state state = queues[q];
        if (!state.configured) continue;
        if (state.pending.size() != 0)
          fail($sformatf("queue %0d: %0d jobs never completed", q, state.pending.size()));
        apb.read_expect(queue_register(q, RSY_QR_DESC_HEAD), state.desc_head, "DESC_HEAD");
        apb.read_expect(queue_register(q, RSY_QR_CAND_TAIL), state.cand_tail, "CAND_TAIL");
        apb.read_expect(queue_register(q, RSY_QR_JOBS), state.jobs, "JOBS");
        apb.read_expect(queue_register(q, RSY_QR_RECORDS), state.records, "RECORDS");
        apb.read_expect(queue_register(q, RSY_QR_DROP_SPECTRUM), state.drop_spectrum,
                        "DROP_SPECTRUM");
        apb.read_expect(queue_register(q, RSY_QR_DROP_INTERVAL), 0, "DROP_INTERVAL");
        apb.read_expect(queue_register(q, RSY_QR_BINS_LO), state.bin_count[31:0], "BINS_LO");
        apb.read_expect(queue_register(q, RSY_QR_BINS_HI), state.bin_count[63:32], "BINS_HI");
        apb.read_expect(queue_register(q, RSY_QR_READ_ERRORS), state.read_errors, "READ_ERRORS");
        apb.read_expect(queue_register(q, RSY_QR_WRITE_ERRORS), state.write_errors, "WRITE_ERRORS");
        apb.read_ok(queue_register(q, RSY_QR_STATUS), value);
        if (value[RSY_QS_BUSY] || value[RSY_QS_HALT_DESC] || value[RSY_QS_HALT_COMPLETION])
          fail($sformatf("queue %0d: QSTATUS 0x%0h at the end", q, value));
        for (
            longint unsigned a = 0; a < RSY_REC_BYTES * (64'd1 << state.cand_size_log2); a += 4
        ) begin
          value = memory.read32(state.cand_base + a);
          if (value != POISON) begin
            fail($sformatf(
                 "queue %0d: candidate ring byte 0x%0h holds 0x%08h outside any record", q, a, value
                 ));
            break;
          end
        end
      end
      check_stall_credit();
    endtask

    // spectrum bursts the generators must issue for one job
    function void expected_bursts(rsy_job job, ref int unsigned counts[bit [47:0]]);
      for (int unsigned h = 1; h <= RSY_H; h++) begin
        longint unsigned last = ((longint'(job.nbins) - 1) * h) / RSY_H + 1;
        if (last > job.nbins - 1) last = job.nbins - 1;
        for (longint unsigned start = 0; start <= 2 * last; start += 256) begin
          longint unsigned address = job.spectrum_address + start;
          int unsigned beats = RSY_BURST_BEATS;
          if (start + 256 > 2 * last + 2) beats = (2 * last - start) / BEAT_BYTES + 1;
          counts[{address[39:0], beats[7:0]}]++;
        end
      end
    endfunction
  endclass
endpackage

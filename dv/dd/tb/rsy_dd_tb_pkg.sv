package rsy_dd_tb_pkg;
  import rsy_tb_pkg::*;
  import rsy_dd_ref_pkg::*;

  localparam int unsigned DD_BEAT = RSY_DD_BEAT_BYTES;
  localparam int unsigned DD_S = RSY_DD_BEAT_S16;
  localparam int unsigned RECORD_LIMIT = 40;
  localparam bit [7:0] ALL_STATUS = 8'h3f;

  function automatic bit [47:0] burst_key(longint unsigned address, int unsigned beats);
    return {address[39:0], beats[7:0]};
  endfunction

  // APB master, one access at a time
  class rsy_dd_apb_driver;
    virtual rsy_dd_host_if vif;
    bit busy = 0;
    bit expect_one_wait = 1;
    int unsigned timeout_cycles = 200;
    int unsigned last_waits;
    longint unsigned accesses = 0;

    function new(virtual rsy_dd_host_if vif);
      this.vif = vif;
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    task access(bit write, bit [15:0] address, bit [31:0] wdata, output bit [31:0] rdata,
                output bit slverr, input bit [3:0] strobes = 4'hf, bit [2:0] protection = 3'b000);
      while (busy) @(posedge vif.clk);
      busy = 1;
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= write;
      vif.paddr <= address;
      vif.pwdata <= wdata;
      vif.pstrb <= write ? strobes : 4'h0;
      vif.pprot <= protection;
      @(posedge vif.clk);
      vif.penable <= 1;
      last_waits = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        last_waits++;
        if (last_waits > timeout_cycles) begin
          fail($sformatf("apb: no PREADY for %0s 0x%04h after %0d cycles",
                         write ? "write" : "read", address, last_waits));
          break;
        end
      end
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      if (expect_one_wait && last_waits != 1)
        fail($sformatf("apb: %0s 0x%04h took %0d wait states", write ? "write" : "read", address,
                       last_waits));
      if ($isunknown(vif.pslverr) || (!write && $isunknown(vif.prdata)))
        fail($sformatf("apb: unknown PRDATA or PSLVERR at 0x%04h", address));
      vif.psel <= 0;
      vif.penable <= 0;
      accesses++;
      busy = 0;
    endtask
  endclass

  // one descriptor, its expected outcome and what the ports showed of it
  class rsy_dd_job;
    string name;
    rsy_dd_desc_t desc;
    bit [511:0] words;
    rsy_dd_ref_job model;
    bit [7:0] allowed_status;

    // ring place
    bit [15:0] index;
    longint unsigned slot;
    bit posted = 0;

    // reads
    bit row_read_seen = 0;
    longint unsigned first_row_offer;
    longint unsigned last_row_accept;
    int unsigned row_reads[bit [47:0]];
    int unsigned table_reads[bit [47:0]];
    longint unsigned row_bursts = 0;
    bit table_read_seen = 0;
    longint unsigned first_table_accept;
    bit desc_returned = 0;
    longint unsigned desc_return;

    // writes
    rsy_dd_burst_t out_bursts[$];
    bit [1:0] out_resps[$];
    longint unsigned out_beats = 0;
    longint unsigned out_beats_answered = 0;
    int unsigned out_answers = 0;
    bit output_b_seen = 0;
    longint unsigned last_output_b;
    bit record_offered = 0;
    longint unsigned record_offer;
    longint unsigned start_floor = 0;
    bit record_done = 0;
    longint unsigned record_b;
    bit [1:0] record_resp;

    // completion record as read back
    bit checked = 0;
    bit [31:0] record[16];
    int unsigned status;

    // the fields as the engine sees them, cut to their widths
    function new(string name, rsy_dd_desc_t desc);
      this.name = name;
      words = rsy_dd_desc_encode(desc);
      this.desc = rsy_dd_desc_decode(words);
      model = new(this.desc);
      allowed_status = 8'(1) << model.status;
    endfunction

    // shape in one line, for messages
    function string describe();
      return $sformatf("%0s (c %0d s %0d k %0d T_out %0d L %0d shift %0d%0s%0s%0s)", name,
                       desc.c, desc.s, desc.k, desc.tout, desc.len, desc.shift,
                       desc.narrow ? " narrow" : "", desc.use_table ? " table" : "",
                       model.rule != 0 ? $sformatf(", breaks rule %0d", model.rule) : "");
    endfunction

    function longint unsigned table_bytes();
      return 2 * longint'(model.channels());
    endfunction

    function bit holds_table_read(longint unsigned address, int unsigned beats);
      longint unsigned first = desc.table_base / DD_BEAT * DD_BEAT;
      longint unsigned last = desc.table_base + table_bytes();
      return desc.use_table && model.rule == 0 && address >= first
          && address + beats * DD_BEAT <= (last + DD_BEAT - 1) / DD_BEAT * DD_BEAT;
    endfunction
  endclass

  typedef struct {
    rsy_dd_job job;
    longint unsigned address;
    int unsigned beats;
    int unsigned received;
    bit record;
  } open_write_t;

  typedef struct {
    bit [RSY_DD_AXI_DW-1:0] data;
    bit [RSY_DD_AXI_SW-1:0] strobes;
    bit last;
  } w_beat_t;

  // AXI traffic of the engine, given to the job it belongs to. Jobs run one at a time in
  // ring order, so every row read and output write between two completion records belongs
  // to the oldest job not completed.
  class rsy_dd_monitor;
    rsy_dd_job order[$];
    open_write_t open_writes[$];
    open_write_t answered[$];
    w_beat_t early_beats[$];
    longint unsigned aw_offers = 0;
    longint unsigned w_bursts = 0;
    int unsigned w_beat_index = 0;
    longint unsigned completions = 0;
    longint unsigned descriptor_reads = 0;
    longint unsigned table_bursts = 0;
    longint unsigned row_bursts = 0;
    longint unsigned out_w_beats = 0;
    longint unsigned last_record_b = 0;
    longint unsigned desc_open_address;
    int unsigned rows_open = 0;
    bit check_data = 1;
    int unsigned verbose = 0;

    function void forget();
      rows_open = 0;
      open_writes.delete();
      answered.delete();
      early_beats.delete();
      aw_offers = 0;
      w_bursts = 0;
      w_beat_index = 0;
    endfunction

    function rsy_dd_job current(string what);
      if (order.size() == 0) begin
        fail($sformatf("monitor: %0s with no job posted", what));
        return null;
      end
      return order[0];
    endfunction

    function void on_ar_offer(longint unsigned cycle, bit [6:0] id);
      rsy_dd_job job;
      if (id >= RSY_DD_RD_TAGS) return;
      job = current("row read offered");
      if (job != null && !job.row_read_seen) begin
        job.row_read_seen = 1;
        job.first_row_offer = cycle;
      end
    endfunction

    function void on_ar(longint unsigned cycle, bit [6:0] id, longint unsigned address,
                        int unsigned beats);
      if (verbose > 1)
        $display("[%0d] monitor: AR id %0d 0x%0h %0d beats", cycle, id, address, beats);
      if (id < RSY_DD_RD_TAGS) begin
        rsy_dd_job job = current("row read");
        row_bursts++;
        rows_open++;
        if (job == null) return;
        if (job.model.rule != 0)
          fail($sformatf("%0s: row read 0x%0h of an invalid descriptor", job.name, address));
        job.row_reads[burst_key(address, beats)]++;
        job.row_bursts++;
        job.last_row_accept = cycle;
      end else if (id == RSY_DD_DESC_ID) begin
        bit found = 0;
        descriptor_reads++;
        desc_open_address = address;
        foreach (order[i])
        if (order[i].slot == address) begin
          found = 1;
          break;
        end
        if (!found)
          fail($sformatf("monitor: descriptor read 0x%0h is no posted descriptor's slot", address));
      end else if (id == RSY_DD_TABLE_ID) begin
        bit found = 0;
        table_bursts++;
        foreach (order[i]) begin
          if (!found && order[i].holds_table_read(address, beats)) begin
            order[i].table_reads[burst_key(address, beats)]++;
            if (!order[i].table_read_seen) begin
              order[i].table_read_seen = 1;
              order[i].first_table_accept = cycle;
            end
            found = 1;
          end
        end
        if (!found)
          fail($sformatf("monitor: table read 0x%0h of %0d beats is in no posted job's table",
                         address, beats));
      end
    endfunction

    // the record follows the B of every output burst and the last beat of every row read
    function void on_aw_offer(longint unsigned cycle, longint unsigned address);
      aw_offers++;
      if (order.size() > 0 && address == order[0].slot && !order[0].record_offered) begin
        order[0].record_offered = 1;
        order[0].record_offer = cycle;
        order[0].start_floor = last_record_b;
        if (order[0].desc_returned && order[0].desc_return > last_record_b)
          order[0].start_floor = order[0].desc_return;
        if (order[0].out_answers != order[0].out_bursts.size())
          fail($sformatf("%0s: completion record offered with %0d of %0d output bursts answered",
                         order[0].name, order[0].out_answers, order[0].out_bursts.size()));
        if (rows_open != 0)
          fail($sformatf("%0s: completion record offered with %0d row reads outstanding",
                         order[0].name, rows_open));
      end
    endfunction

    // a slot is read again only after its previous job has completed, so the oldest job at the
    // slot owns the beat
    function void on_r(longint unsigned cycle, bit [6:0] id, bit last);
      if (id < RSY_DD_RD_TAGS && last) rows_open--;
      if (id == RSY_DD_DESC_ID && last)
        foreach (order[i])
        if (order[i].slot == desc_open_address) begin
          order[i].desc_returned = 1;
          order[i].desc_return = cycle;
          break;
        end
    endfunction

    function void on_aw(longint unsigned cycle, longint unsigned address, int unsigned beats);
      open_write_t write;
      write.job = current("write");
      write.address = address;
      write.beats = beats;
      write.received = 0;
      write.record = write.job != null && address == write.job.slot;
      if (verbose > 1) $display("[%0d] monitor: AW 0x%0h %0d beats", cycle, address, beats);
      if (write.record && beats * DD_BEAT != RSY_DD_DESC_BYTES)
        fail($sformatf("%0s: completion record of %0d beats", write.job.name, beats));
      if (write.job != null && !write.record) write.job.out_bursts.push_back('{address, beats});
      open_writes.push_back(write);
      match_beats();
    endfunction

    // a W beat may be offered only once its burst's AW has been offered
    function void on_w_valid();
      if (w_beat_index == 0 && aw_offers <= w_bursts)
        fail("monitor: W beat offered before its burst's AW");
    endfunction

    function void on_w(longint unsigned cycle, bit [RSY_DD_AXI_DW-1:0] data,
                       bit [RSY_DD_AXI_SW-1:0] strobes, bit last);
      w_beat_t beat;
      beat.data = data;
      beat.strobes = strobes;
      beat.last = last;
      if (!(&strobes)) fail($sformatf("monitor: W beat with strobes 0x%0h", strobes));
      w_beat_index = last ? 0 : w_beat_index + 1;
      if (last) w_bursts++;
      early_beats.push_back(beat);
      match_beats();
    endfunction

    function void match_beats();
      while (open_writes.size() > 0 && early_beats.size() > 0) begin
        w_beat_t beat = early_beats.pop_front();
        longint unsigned address = open_writes[0].address + open_writes[0].received * DD_BEAT;
        rsy_dd_job job = open_writes[0].job;
        if (job != null && !open_writes[0].record) begin
          job.out_beats++;
          out_w_beats++;
          if (check_data) check_beat(job, address, beat.data);
        end
        open_writes[0].received++;
        if (open_writes[0].received == open_writes[0].beats)
          answered.push_back(open_writes.pop_front());
      end
    endfunction

    // every output beat holds exactly the samples of the math
    function void check_beat(rsy_dd_job job, longint unsigned address,
                             bit [RSY_DD_AXI_DW-1:0] data);
      int unsigned wrong = 0;
      for (int unsigned n = 0; n < DD_S; n++) begin
        int expected = job.model.expected_at(address + 2 * n);
        if (expected < 0 || data[16*n+:16] != expected[15:0]) begin
          if (wrong == 0)
            fail($sformatf("%0s: output beat 0x%0h sample %0d is 0x%04h, expected %0s", job.name,
                           address, n, data[16*n+:16],
                           expected < 0 ? "no write there" : $sformatf("0x%04h", expected)));
          wrong++;
        end
      end
    endfunction

    function void on_b(longint unsigned cycle, bit [1:0] resp);
      open_write_t write;
      if (answered.size() == 0) begin
        fail("monitor: B response with no burst whose W beats are complete");
        return;
      end
      write = answered.pop_front();
      if (write.job == null) return;
      if (write.record) begin
        write.job.record_done = 1;
        write.job.record_b = cycle;
        write.job.record_resp = resp;
        last_record_b = cycle;
        completions++;
        if (verbose > 0)
          $display("[%0d] monitor: completion record of %0s acknowledged", cycle, write.job.name);
        if (order.size() > 0 && order[0] == write.job) void'(order.pop_front());
      end else begin
        write.job.out_resps.push_back(resp);
        write.job.out_answers++;
        write.job.output_b_seen = 1;
        write.job.last_output_b = cycle;
        if (resp == RSY_DD_RESP_OKAY) write.job.out_beats_answered += write.beats;
      end
    endfunction
  endclass

  // host: memory layout, descriptor ring, APB, completion service and checks
  class rsy_dd_host;
    rsy_dd_apb_driver apb;
    rsy_mem memory;
    rsy_dd_monitor monitor;
    rsy_rand random;
    virtual rsy_dd_host_if vif;

    longint unsigned desc_base = 0;
    int unsigned desc_size_log2 = 1;
    bit [15:0] tail = 0;
    bit [15:0] head = 0;
    bit [15:0] rung_tail = 0;
    rsy_dd_job pending[$];
    rsy_dd_job completed[$];
    bit use_irq = 0;
    int unsigned poll_cycles = 32;
    longint unsigned next_address = 64'h40_0000_0000;
    int unsigned verbose = 0;

    // totals of the completion records, for the counters
    longint unsigned jobs = 0;
    longint unsigned out_samples = 0;
    longint unsigned sat_samples = 0;
    longint unsigned read_errors = 0;
    longint unsigned write_errors = 0;
    int unsigned status_count[8];

    function new(virtual rsy_dd_host_if vif, rsy_dd_monitor monitor, int unsigned seed);
      this.vif = vif;
      apb = new(vif);
      random = new(seed, 3);
      memory = shared_memory();
      this.monitor = monitor;
    endfunction

    // memory is handed out upwards with an unmapped page between blocks
    function longint unsigned allocate(longint unsigned bytes, longint unsigned align = 4096,
                                       longint unsigned offset = 0);
      longint unsigned address = ((next_address + align - 1) / align) * align + offset;
      next_address = address + bytes + 4096;
      return address;
    endfunction

    // memory fill and read

    function void write_samples(longint unsigned address, ref int unsigned samples[],
                                input bit narrow);
      longint unsigned bytes = samples.size() * (narrow ? 1 : 2);
      longint unsigned offset = 0;
      while (offset < bytes) begin
        longint unsigned line_address = address + offset;
        int unsigned position = line_address & 63;
        bit [511:0] line = '0;
        bit [63:0] strobes = '0;
        while (position < 64 && offset < bytes) begin
          int unsigned sample = narrow ? samples[offset] : samples[offset/2];
          line[8*position+:8] = narrow ? sample[7:0] : (offset[0] ? sample[15:8] : sample[7:0]);
          strobes[position] = 1;
          position++;
          offset++;
        end
        memory.write_line(line_address, line, strobes);
      end
    endfunction

    function void read_samples(longint unsigned address, int unsigned count, bit narrow,
                               ref int unsigned samples[]);
      bit [511:0] line;
      longint unsigned line_index = '1;
      samples = new[count];
      for (int unsigned n = 0; n < count; n++) begin
        longint unsigned byte_address = address + n * (narrow ? 1 : 2);
        if (byte_address >> 6 != line_index) begin
          line_index = byte_address >> 6;
          line = memory.read_line(byte_address);
        end
        samples[n] = narrow ? line[8*(byte_address&63)+:8] : line[8*(byte_address&63)+:16];
      end
    endfunction

    function void write_rows(longint unsigned base, longint unsigned pitch,
                             ref int unsigned rows[][], input bit narrow);
      foreach (rows[r]) write_samples(base + r * pitch, rows[r], narrow);
    endfunction

    function void read_rows(longint unsigned base, longint unsigned pitch, int unsigned count,
                            int unsigned samples, ref int unsigned rows[][]);
      rows = new[count];
      foreach (rows[r]) read_samples(base + r * pitch, samples, 0, rows[r]);
    endfunction

    function void write_table(longint unsigned base, ref int unsigned entries[]);
      write_samples(base, entries, 0);
    endfunction

    function void fill(longint unsigned address, longint unsigned bytes, bit [31:0] pattern);
      memory.fill_lines(address, bytes, pattern);
    endfunction

    // APB access

    task apb_read(bit [15:0] address, output bit [31:0] data, output bit slverr);
      apb.access(0, address, 0, data, slverr);
    endtask

    task apb_write(bit [15:0] address, bit [31:0] data, output bit slverr);
      bit [31:0] unused;
      apb.access(1, address, data, unused, slverr);
    endtask

    task read_ok(bit [15:0] address, output bit [31:0] data);
      bit slverr;
      apb_read(address, data, slverr);
      if (slverr) fail($sformatf("apb: read 0x%04h returned PSLVERR", address));
    endtask

    task write_ok(bit [15:0] address, bit [31:0] data);
      bit slverr;
      apb_write(address, data, slverr);
      if (slverr) fail($sformatf("apb: write 0x%04h = 0x%08h returned PSLVERR", address, data));
    endtask

    task read_expect(bit [15:0] address, bit [31:0] expected, string what);
      bit [31:0] data;
      read_ok(address, data);
      if (data !== expected)
        fail($sformatf("%0s: 0x%04h reads 0x%08h, expected 0x%08h", what, address, data, expected));
    endtask

    task read64(bit [15:0] low_address, output longint unsigned value);
      bit [31:0] low;
      bit [31:0] high;
      read_ok(low_address, low);
      read_ok(low_address + 4, high);
      value = {high, low};
    endtask

    task idle(int unsigned cycles);
      repeat (cycles) @(posedge vif.clk);
    endtask

    // ring and controls

    task setup_ring(int unsigned size_log2, longint unsigned base = 0);
      if (base == 0) base = allocate(64 << size_log2);
      desc_base = base;
      desc_size_log2 = size_log2;
      tail = 0;
      head = 0;
      rung_tail = 0;
      write_ok(RSY_DD_REG_DESC_BASE_LO, base[31:0]);
      write_ok(RSY_DD_REG_DESC_BASE_HI, 32'(base[39:32]));
      write_ok(RSY_DD_REG_DESC_SIZE, size_log2);
    endtask

    task enable(bit on = 1);
      write_ok(RSY_DD_REG_CTRL, on ? 32'h1 : 32'h0);
    endtask

    task enable_irq(bit on = 1);
      use_irq = on;
      write_ok(RSY_DD_REG_IRQ_ENABLE, on ? (32'h1 << RSY_DD_IRQ_DONE) : 32'h0);
    endtask

    // a job whose model is computed from its input rows and table entries
    function rsy_dd_job new_job(string name, rsy_dd_desc_t desc, ref int unsigned rows[][],
                                ref int unsigned entries[]);
      rsy_dd_job job = new(name, desc);
      if (job.model.rule == 0) begin
        if (desc.use_table) job.model.set_offsets(entries);
        job.model.compute(rows);
      end
      job.allowed_status = 8'(1) << job.model.status;
      return job;
    endfunction

    function bit [15:0] in_flight();
      return tail - head;
    endfunction

    // a full ring is waited out, with the doorbell rung first for what it holds
    task post_descriptor(rsy_dd_job job, bit doorbell = 1);
      while (in_flight() >= (1 << desc_size_log2)) begin
        if (rung_tail != tail) ring_doorbell();
        service();
      end
      job.index = tail;
      job.slot = desc_base + 64 * (tail % (1 << desc_size_log2));
      for (int w = 0; w < 16; w++) memory.write32(job.slot + 4 * w, job.words[32*w+:32]);
      job.posted = 1;
      monitor.order.push_back(job);
      pending.push_back(job);
      tail++;
      if (verbose > 0) $display("host: post %0s at index %0d", job.describe(), job.index);
      if (doorbell) ring_doorbell();
    endtask

    task ring_doorbell();
      rung_tail = tail;
      write_ok(RSY_DD_REG_DESC_TAIL, 32'(tail));
    endtask

    // one round of service: wait for an interrupt or a poll interval, then check every job
    // that DESC_HEAD has passed
    task service();
      bit [31:0] value;
      if (use_irq) begin
        int unsigned waited = 0;
        while (vif.irq !== 1'b1 && waited < 4 * poll_cycles) begin
          @(posedge vif.clk);
          waited++;
        end
        if (vif.irq === 1'b1) begin
          read_ok(RSY_DD_REG_IRQ_STATUS, value);
          write_ok(RSY_DD_REG_IRQ_STATUS, value);
        end
      end else begin
        idle(poll_cycles);
      end
      read_ok(RSY_DD_REG_DESC_HEAD, value);
      while (head != value[15:0]) begin
        if (pending.size() == 0) begin
          fail($sformatf("host: DESC_HEAD %0d passes tail %0d", value[15:0], tail));
          break;
        end
        check_job(pending.pop_front());
        head++;
      end
    endtask

    task wait_completion(rsy_dd_job job);
      while (!job.checked) service();
    endtask

    task wait_all();
      if (rung_tail != tail) ring_doorbell();
      while (pending.size() > 0) service();
    endtask

    function automatic void expected_reads(rsy_dd_job job, int unsigned groups,
                                           ref int unsigned counts[bit [47:0]]);
      rsy_dd_burst_t bursts[$];
      for (int unsigned q = 0; q < groups; q++) job.model.read_bursts(q, bursts);
      foreach (bursts[i]) counts[burst_key(bursts[i].address, bursts[i].beats)]++;
    endfunction

    function automatic void expected_writes(rsy_dd_job job, int unsigned groups,
                                            ref int unsigned counts[bit [47:0]]);
      rsy_dd_burst_t bursts[$];
      for (int unsigned q = 0; q < groups; q++) job.model.write_bursts(q, bursts);
      foreach (bursts[i]) counts[burst_key(bursts[i].address, bursts[i].beats)]++;
    endfunction

    // seen bursts against expected ones: all of them exactly once, or a subset when the job
    // stopped early
    function automatic void compare_bursts(rsy_dd_job job, string what,
                                           ref int unsigned seen[bit [47:0]],
                                           ref int unsigned expected[bit [47:0]],
                                           input bit exact);
      int unsigned reported = 0;
      foreach (seen[key]) begin
        int unsigned most = expected.exists(key) ? expected[key] : 0;
        if (seen[key] > most && reported++ < 4)
          fail($sformatf("%0s: %0s burst 0x%0h of %0d beats seen %0d times, expected %0d",
                         job.name, what, key[47:8], key[7:0], seen[key], most));
      end
      if (exact)
        foreach (expected[key]) begin
          int unsigned count = seen.exists(key) ? seen[key] : 0;
          if (count < expected[key] && reported++ < 8)
            fail($sformatf("%0s: %0s burst 0x%0h of %0d beats seen %0d times, expected %0d",
                           job.name, what, key[47:8], key[7:0], count, expected[key]));
        end
    endfunction

    function void check_job(rsy_dd_job job);
      rsy_dd_ref_job model = job.model;
      int unsigned expected_rows[bit [47:0]];
      int unsigned expected_table[bit [47:0]];
      int unsigned expected_out[bit [47:0]];
      int unsigned seen_out[bit [47:0]];
      rsy_dd_burst_t table_list[$];
      bit whole;
      longint unsigned span;

      if (!job.record_done)
        fail($sformatf("%0s: DESC_HEAD passed it before its record's B", job.name));
      for (int w = 0; w < 16; w++) job.record[w] = memory.read32(job.slot + 4 * w);
      job.status = job.record[RSY_DD_CW_STATUS][2:0];
      job.checked = 1;
      completed.push_back(job);
      jobs++;
      status_count[job.status]++;
      out_samples += job.record[RSY_DD_CW_SAMPLES];
      sat_samples += job.record[RSY_DD_CW_SATURATED];
      if (job.status == RSY_DD_ST_READ_ERROR) read_errors++;
      if (job.status == RSY_DD_ST_WRITE_ERROR) write_errors++;
      if (verbose > 0)
        $display("host: %0s completed with status %0d, %0d cycles", job.name, job.status,
                 job.record[RSY_DD_CW_CYCLES]);

      // record fields
      if (!job.allowed_status[job.status])
        fail($sformatf("%0s: status %0d, expected one of 0x%02h (first failing rule %0d)",
                       job.describe(), job.status, job.allowed_status, model.rule));
      if (!job.record[RSY_DD_CW_STATUS][RSY_DD_CW_DONE_BIT])
        fail($sformatf("%0s: record word 0 0x%08h lacks the done bit", job.name,
                       job.record[RSY_DD_CW_STATUS]));
      if (job.record[RSY_DD_CW_TAG] != job.desc.tag)
        fail($sformatf("%0s: record tag 0x%08h, expected 0x%08h", job.name,
                       job.record[RSY_DD_CW_TAG], job.desc.tag));
      for (int w = 5; w < 16; w++)
        if (job.record[w] != 0)
          fail($sformatf("%0s: record word %0d is 0x%08h", job.name, w, job.record[w]));
      if (job.record[RSY_DD_CW_SAMPLES] != job.out_beats * DD_S)
        fail($sformatf("%0s: record gives %0d samples written, %0d output beats were seen",
                       job.name, job.record[RSY_DD_CW_SAMPLES], job.out_beats));

      // start after previous B and own descriptor
      if (job.record_offered && job.record[RSY_DD_CW_CYCLES] > job.record_offer - job.start_floor)
        fail($sformatf("%0s: record gives %0d cycles, more than the %0d from %0s to its record AW",
                       job.name, job.record[RSY_DD_CW_CYCLES], job.record_offer - job.start_floor,
                       "the previous record's B or its descriptor's last beat"));

      whole = job.status == RSY_DD_ST_OK;
      if (job.status == RSY_DD_ST_INVALID) begin
        if (job.row_bursts != 0 || job.out_bursts.size() != 0 || job.table_reads.size() != 0)
          fail($sformatf("%0s: invalid descriptor read %0d row bursts and wrote %0d bursts",
                         job.name, job.row_bursts, job.out_bursts.size()));
        if (job.record[RSY_DD_CW_SATURATED] != 0)
          fail($sformatf("%0s: invalid descriptor counted saturations", job.name));
        if (job.record[RSY_DD_CW_CYCLES] > RECORD_LIMIT)
          fail($sformatf("%0s: invalid descriptor took %0d cycles", job.name,
                         job.record[RSY_DD_CW_CYCLES]));
        return;
      end
      if (model.rule != 0) return;

      // cycle count against the ports. A job with a table can start before its first table
      // burst has returned, and the wait for it counts, so only the lower bound holds there.
      if (job.row_read_seen) begin
        span = job.record_offer - job.first_row_offer;
        if (!job.record_offered) fail($sformatf("%0s: no completion AW offer seen", job.name));
        else if (job.record[RSY_DD_CW_CYCLES] < span
                 || !job.desc.use_table && job.record[RSY_DD_CW_CYCLES] > span + RECORD_LIMIT)
          fail($sformatf("%0s: record gives %0d cycles, first row AR to record AW is %0d",
                         job.name, job.record[RSY_DD_CW_CYCLES], span));
      end

      // saturation count
      if (whole && job.record[RSY_DD_CW_SATURATED] != model.saturated())
        fail($sformatf("%0s: %0d saturated samples recorded, expected %0d", job.name,
                       job.record[RSY_DD_CW_SATURATED], model.saturated()));
      if (!whole && job.record[RSY_DD_CW_SATURATED] > model.saturated())
        fail($sformatf("%0s: %0d saturated samples recorded, at most %0d expected", job.name,
                       job.record[RSY_DD_CW_SATURATED], model.saturated()));

      // reads, table reads and writes
      expected_reads(job, model.groups_run(), expected_rows);
      compare_bursts(job, "row", job.row_reads, expected_rows, whole);
      model.table_bursts(table_list);
      foreach (table_list[i])
      expected_table[burst_key(table_list[i].address, table_list[i].beats)]++;
      compare_bursts(job, "table", job.table_reads, expected_table, whole);
      expected_writes(job, model.groups_run(), expected_out);
      foreach (job.out_bursts[i])
      seen_out[burst_key(job.out_bursts[i].address, job.out_bursts[i].beats)]++;
      compare_bursts(job, "output", seen_out, expected_out, whole);

      if (whole) check_memory(job);
    endfunction

    // every output row in memory, sample by sample
    function void check_memory(rsy_dd_job job);
      int unsigned wrong = 0;
      for (int unsigned row = 0; row < job.model.channels(); row++) begin
        int unsigned samples[];
        read_samples(job.model.output_row_address(row), job.desc.tout, 0, samples);
        foreach (samples[t])
        if (samples[t] != job.model.out[row][t]) begin
          if (wrong++ < 4)
            fail($sformatf("%0s: output row %0d time %0d holds %0d, expected %0d", job.name, row,
                           t, samples[t], job.model.out[row][t]));
        end
      end
      if (wrong > 4) fail($sformatf("%0s: %0d output samples wrong in all", job.name, wrong));
    endfunction

    // counters and ring pointers against the records
    task final_checks();
      bit [31:0] value;
      longint unsigned wide;
      read_expect(RSY_DD_REG_DESC_HEAD, 32'(head), "DESC_HEAD");
      read_expect(RSY_DD_REG_JOBS, 32'(jobs), "JOBS");
      read_expect(RSY_DD_REG_READ_ERRORS, 32'(read_errors), "READ_ERRORS");
      read_expect(RSY_DD_REG_WRITE_ERRORS, 32'(write_errors), "WRITE_ERRORS");
      read64(RSY_DD_REG_OUT_SAMPLES_LO, wide);
      if (wide != out_samples)
        fail($sformatf("OUT_SAMPLES %0d, records give %0d", wide, out_samples));
      if (wide != monitor.out_w_beats * DD_S)
        fail($sformatf("OUT_SAMPLES %0d, %0d output beats were seen", wide, monitor.out_w_beats));
      read64(RSY_DD_REG_SAT_SAMPLES_LO, wide);
      if (wide != sat_samples)
        fail($sformatf("SAT_SAMPLES %0d, records give %0d", wide, sat_samples));
      read_ok(RSY_DD_REG_STATUS, value);
      if (value[RSY_DD_STS_BUSY]) fail($sformatf("STATUS 0x%0h busy after the last job", value));
      if (pending.size() != 0) fail($sformatf("%0d jobs never completed", pending.size()));
    endtask
  endclass

endpackage

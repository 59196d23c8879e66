module rsy_dd_rtn_tb;
  `include "rsy_dd_params.vh"

  localparam int R = RSY_DD_R;
  localparam int DW = RSY_DD_AXI_DW;
  localparam int IDW = RSY_DD_AXI_IDW;
  localparam int TAGS = RSY_DD_RD_TAGS;
  localparam int TW = RSY_DD_TAG_W;
  localparam int RW = RSY_DD_ROW_W;
  localparam int SW = RSY_DD_SLOT_W;
  localparam int BW = RSY_DD_BURST_W;
  localparam int AW = RSY_DD_RING_AW;
  localparam int BB = RSY_DD_BURST_BEATS;
  localparam int SLOTS = RSY_DD_RING_SLOTS;
  localparam int WORDS = SLOTS * BB;
  localparam int WATCHDOG = 100000;

  typedef logic [DW-1:0] beat_t;

  typedef struct {
    bit live;
    int ring;
    int slot;
    int word;
    int len;
    int sent;
    longint ar_cycle;
    bit error_sent;
    bit clean;
    bit filled;
    bit loose;
    longint beat_cycle;
    beat_t data[BB];
    logic [1:0] resp[BB];
    bit written[BB];
  } burst_t;

  typedef struct {
    beat_t data;
    logic [1:0] resp;
    logic last;
  } routed_t;

  logic clk = 1'b0;
  logic rst_n;
  logic axi_rvalid;
  logic axi_rready;
  logic [IDW-1:0] axi_rid;
  beat_t axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic job_start;
  logic job_stop;
  logic fetch_tag_valid;
  logic [TW-1:0] fetch_tag_id;
  logic [RW-1:0] fetch_tag_ring;
  logic [SW-1:0] fetch_tag_slot;
  logic [BW-1:0] fetch_tag_word;
  logic [R-1:0] tree_ring_read;
  logic [R*AW-1:0] tree_ring_addr;
  logic rtn_tag_free;
  logic [TW-1:0] rtn_tag_free_id;
  logic rtn_row_error;
  logic rtn_desc_valid;
  beat_t rtn_desc_data;
  logic [1:0] rtn_desc_resp;
  logic rtn_desc_last;
  logic rtn_table_valid;
  beat_t rtn_table_data;
  logic [1:0] rtn_table_resp;
  logic rtn_table_last;
  logic rtn_fill_valid;
  logic [RW-1:0] rtn_fill_ring;
  logic [SW-1:0] rtn_fill_slot;
  logic [R-1:0] rtn_ring_grant;
  logic [R*DW-1:0] rtn_ring_data;

  always #1 clk = !clk;

  rsy_dd_rtn u_dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .axi_rvalid     (axi_rvalid),
    .axi_rready     (axi_rready),
    .axi_rid        (axi_rid),
    .axi_rdata      (axi_rdata),
    .axi_rresp      (axi_rresp),
    .axi_rlast      (axi_rlast),
    .job_start      (job_start),
    .job_stop       (job_stop),
    .fetch_tag_valid(fetch_tag_valid),
    .fetch_tag_id   (fetch_tag_id),
    .fetch_tag_ring (fetch_tag_ring),
    .fetch_tag_slot (fetch_tag_slot),
    .fetch_tag_word (fetch_tag_word),
    .tree_ring_read (tree_ring_read),
    .tree_ring_addr (tree_ring_addr),
    .rtn_tag_free   (rtn_tag_free),
    .rtn_tag_free_id(rtn_tag_free_id),
    .rtn_row_error  (rtn_row_error),
    .rtn_desc_valid (rtn_desc_valid),
    .rtn_desc_data  (rtn_desc_data),
    .rtn_desc_resp  (rtn_desc_resp),
    .rtn_desc_last  (rtn_desc_last),
    .rtn_table_valid(rtn_table_valid),
    .rtn_table_data (rtn_table_data),
    .rtn_table_resp (rtn_table_resp),
    .rtn_table_last (rtn_table_last),
    .rtn_fill_valid (rtn_fill_valid),
    .rtn_fill_ring  (rtn_fill_ring),
    .rtn_fill_slot  (rtn_fill_slot),
    .rtn_ring_grant (rtn_ring_grant),
    .rtn_ring_data  (rtn_ring_data)
  );

  // bench state
  string test_name;
  int errors;
  longint cycle;
  burst_t bursts[TAGS];
  int outstanding;
  bit slot_busy[R][SLOTS];
  int next_slot[R];
  beat_t mem[R][WORDS];
  bit known[R][WORDS];
  int busy_words[R][WORDS];
  longint release_at[R][WORDS];
  longint last_beat_cycle[R];
  routed_t desc_queue[$];
  routed_t table_queue[$];
  int pending_row_errors;

  // requests of this cycle, and the checks they leave for the next
  bit request_known[R];
  beat_t request_data[R];
  bit check_pending[R];
  bit check_known[R];
  beat_t check_data[R];
  int fill_read_word[R];

  // knobs
  int p_ar;
  int p_beat;
  int p_route;
  int p_read;
  int p_error;
  int ring_span;
  bit issue;
  bit quiet;
  bit stop_request;

  // tallies
  int bursts_issued;
  int bursts_freed;
  int fills_expected;
  int fills_seen;
  int error_bursts;
  int row_errors_seen;
  int reads_checked;
  int fill_reads_checked;
  int routed_checked;
  int refusals;
  int stops;

  task automatic fail(string text);
    errors++;
    $error("%0t cycle %0d: %s", $time, cycle, text);
  endtask

  function automatic beat_t random_beat();
    beat_t value;
    for (int chunk = 0; chunk < DW / 32; chunk++) value[chunk*32+:32] = $urandom;
    return value;
  endfunction

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  task automatic clear_bench();
    outstanding = 0;
    pending_row_errors = 0;
    desc_queue.delete();
    table_queue.delete();
    for (int tag = 0; tag < TAGS; tag++) bursts[tag].live = 0;
    for (int ring = 0; ring < R; ring++) begin
      next_slot[ring] = 0;
      last_beat_cycle[ring] = -100;
      check_pending[ring] = 0;
      fill_read_word[ring] = -1;
      for (int slot = 0; slot < SLOTS; slot++) slot_busy[ring][slot] = 0;
      for (int word = 0; word < WORDS; word++) begin
        known[ring][word] = 0;
        busy_words[ring][word] = 0;
        release_at[ring][word] = -1;
      end
    end
  endtask

  task automatic drive_idle();
    axi_rvalid = 1'b0;
    axi_rid = '0;
    axi_rdata = '0;
    axi_rresp = 2'b00;
    axi_rlast = 1'b0;
    fetch_tag_valid = 1'b0;
    fetch_tag_id = '0;
    fetch_tag_ring = '0;
    fetch_tag_slot = '0;
    fetch_tag_word = '0;
    tree_ring_read = '0;
    tree_ring_addr = '0;
    job_start = 1'b0;
  endtask

  // reset: ready stays low while reset is held and rises the cycle after release
  task automatic reset_dut(int length);
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    clear_bench();
    repeat (length) begin
      @(negedge clk);
      if (axi_rready !== 1'b0) fail("axi_rready high in reset");
    end
    rst_n = 1'b1;
    if (axi_rready !== 1'b0) fail("axi_rready high in the release cycle");
    @(negedge clk);
    if (axi_rready !== 1'b1) fail("axi_rready low in the cycle after release");
  endtask

  // outputs of the last edge
  task automatic observe();
    for (int ring = 0; ring < R; ring++) begin
      for (int word = 0; word < WORDS; word++) begin
        if (release_at[ring][word] == cycle) begin
          busy_words[ring][word]--;
          release_at[ring][word] = -1;
        end
      end
    end

    for (int ring = 0; ring < R; ring++) begin
      if (check_pending[ring]) begin
        check_pending[ring] = 0;
        if (check_known[ring]) begin
          reads_checked++;
          if (rtn_ring_data[ring*DW+:DW] !== check_data[ring])
            fail($sformatf("ring %0d read data differs from the last beat written", ring));
        end
      end
    end

    if (rtn_fill_valid) begin
      int found = -1;
      fills_seen++;
      if (job_stop) fail("fill notice while job_stop is high");
      for (int tag = 0; tag < TAGS; tag++) begin
        if (bursts[tag].live && bursts[tag].ring == rtn_fill_ring
            && bursts[tag].slot == rtn_fill_slot)
          found = tag;
      end
      if (found < 0) begin
        fail($sformatf("fill notice for ring %0d slot %0d with no burst", rtn_fill_ring,
                       rtn_fill_slot));
      end else if (bursts[found].sent != bursts[found].len) begin
        fail($sformatf("fill notice for tag %0d before its last beat", found));
      end else if (!bursts[found].clean && !bursts[found].loose) begin
        fail($sformatf("fill notice for tag %0d, which had a dropped beat", found));
      end else if (bursts[found].filled) begin
        fail($sformatf("second fill notice for tag %0d", found));
      end else begin
        bursts[found].filled = 1;
        if (bursts[found].loose) fills_expected++;
        for (int beat = 0; beat < bursts[found].len; beat++) begin
          int word = rtn_fill_slot * BB + bursts[found].word + beat;
          mem[rtn_fill_ring][word] = bursts[found].data[beat];
          known[rtn_fill_ring][word] = 1;
          busy_words[rtn_fill_ring][word]--;
        end
        fill_read_word[rtn_fill_ring] = rtn_fill_slot * BB + bursts[found].word +
            $urandom_range(bursts[found].len - 1);
      end
    end

    if (rtn_tag_free) begin
      int tag = rtn_tag_free_id;
      bursts_freed++;
      if (!bursts[tag].live) begin
        fail($sformatf("free of tag %0d, which is not outstanding", tag));
      end else if (bursts[tag].sent != bursts[tag].len) begin
        fail($sformatf("free of tag %0d before its last beat", tag));
      end else begin
        if (bursts[tag].filled != bursts[tag].clean && !bursts[tag].loose)
          fail($sformatf("tag %0d freed with fill %0d, expected %0d", tag, bursts[tag].filled,
                         bursts[tag].clean));
        if (!bursts[tag].filled) begin
          // a dropped burst: its written beats stand, checked after the write settles
          for (int beat = 0; beat < bursts[tag].len; beat++) begin
            int word = bursts[tag].slot * BB + bursts[tag].word + beat;
            if (bursts[tag].loose) begin
              known[bursts[tag].ring][word] = 0;
            end else if (bursts[tag].written[beat]) begin
              mem[bursts[tag].ring][word] = bursts[tag].data[beat];
              known[bursts[tag].ring][word] = 1;
            end
            release_at[bursts[tag].ring][word] = cycle + 3;
          end
        end
        bursts[tag].live = 0;
        slot_busy[bursts[tag].ring][bursts[tag].slot] = 0;
        outstanding--;
      end
    end

    if (rtn_row_error) begin
      row_errors_seen++;
      if (pending_row_errors == 0) fail("row error with no burst error outstanding");
      else pending_row_errors--;
    end

    if (rtn_desc_valid) begin
      routed_checked++;
      if (desc_queue.size() == 0) begin
        fail("descriptor beat with none sent");
      end else begin
        routed_t expect_beat = desc_queue.pop_front();
        if (rtn_desc_data !== expect_beat.data || rtn_desc_resp !== expect_beat.resp
            || rtn_desc_last !== expect_beat.last)
          fail("descriptor beat differs from the R beat");
      end
    end

    if (rtn_table_valid) begin
      routed_checked++;
      if (table_queue.size() == 0) begin
        fail("table beat with none sent");
      end else begin
        routed_t expect_beat = table_queue.pop_front();
        if (rtn_table_data !== expect_beat.data || rtn_table_resp !== expect_beat.resp
            || rtn_table_last !== expect_beat.last)
          fail("table beat differs from the R beat");
      end
    end
  endtask

  task automatic issue_ar();
    int tag = -1;
    int ring;
    int slot;
    int first;
    int start = $urandom_range(TAGS - 1);
    for (int offset = 0; offset < TAGS && tag < 0; offset++) begin
      if (!bursts[(start + offset) % TAGS].live) tag = (start + offset) % TAGS;
    end
    if (tag < 0) return;
    ring = $urandom_range(ring_span - 1);
    slot = next_slot[ring];
    if (slot_busy[ring][slot]) return;
    next_slot[ring] = (slot + 1) % SLOTS;
    slot_busy[ring][slot] = 1;
    first = $urandom_range(BB - 1);

    bursts[tag].live = 1;
    bursts[tag].ring = ring;
    bursts[tag].slot = slot;
    bursts[tag].word = first;
    bursts[tag].len = chance(40) ? BB - first : $urandom_range(1, BB - first);
    bursts[tag].sent = 0;
    bursts[tag].ar_cycle = cycle;
    bursts[tag].error_sent = 0;
    bursts[tag].clean = 1;
    bursts[tag].filled = 0;
    bursts[tag].loose = 0;
    bursts[tag].beat_cycle = -100;
    for (int beat = 0; beat < BB; beat++) begin
      bursts[tag].data[beat] = random_beat();
      bursts[tag].resp[beat] = 2'b00;
      bursts[tag].written[beat] = 0;
    end
    if (chance(p_error)) begin
      int bad = $urandom_range(bursts[tag].len - 1);
      for (int beat = bad; beat < bursts[tag].len; beat++) begin
        if (beat == bad || chance(30)) bursts[tag].resp[beat] = chance(50) ? 2'b10 : 2'b11;
      end
    end
    for (int beat = 0; beat < bursts[tag].len; beat++)
      busy_words[ring][slot*BB+first+beat]++;

    fetch_tag_valid = 1'b1;
    fetch_tag_id = tag;
    fetch_tag_ring = ring;
    fetch_tag_slot = slot;
    fetch_tag_word = first;
    outstanding++;
    bursts_issued++;
  endtask

  task automatic send_row_beat();
    int candidates[$];
    int tag;
    int beat;
    for (int entry = 0; entry < TAGS; entry++) begin
      if (bursts[entry].live && bursts[entry].sent < bursts[entry].len
          && bursts[entry].ar_cycle < cycle)
        candidates.push_back(entry);
    end
    if (candidates.size() == 0) return;
    tag = candidates[$urandom_range(candidates.size() - 1)];
    beat = bursts[tag].sent;

    axi_rvalid = 1'b1;
    axi_rid = tag;
    axi_rdata = bursts[tag].data[beat];
    axi_rresp = bursts[tag].resp[beat];
    axi_rlast = (beat == bursts[tag].len - 1);

    if (axi_rresp[1]) begin
      if (!bursts[tag].error_sent) begin
        pending_row_errors++;
        error_bursts++;
      end
      bursts[tag].error_sent = 1;
    end
    bursts[tag].written[beat] = !bursts[tag].error_sent && !job_stop;
    if (!bursts[tag].written[beat]) bursts[tag].clean = 0;
    if (axi_rlast && bursts[tag].clean) fills_expected++;
    bursts[tag].sent++;
    bursts[tag].beat_cycle = cycle;
    last_beat_cycle[bursts[tag].ring] = cycle;
  endtask

  task automatic send_routed_beat();
    routed_t item;
    bit table_beat = chance(50);
    item.data = random_beat();
    item.resp = chance(10) ? 2'($urandom_range(3)) : 2'b00;
    item.last = chance(50);
    axi_rvalid = 1'b1;
    axi_rid = table_beat ? 7'd65 : 7'd64;
    axi_rdata = item.data;
    axi_rresp = item.resp;
    axi_rlast = item.last;
    if (table_beat) table_queue.push_back(item);
    else desc_queue.push_back(item);
  endtask

  task automatic drive_reads();
    for (int ring = 0; ring < R; ring++) begin
      int word = -1;
      // a read of a filled slot from the notice's cycle on, until one is taken
      if (fill_read_word[ring] >= 0) begin
        word = fill_read_word[ring];
      end else if (chance(p_read)) begin
        word = $urandom_range(WORDS - 1);
      end
      request_known[ring] = 0;
      if (word >= 0) begin
        tree_ring_read[ring] = 1'b1;
        tree_ring_addr[ring*AW+:AW] = word;
        request_known[ring] = known[ring][word] && busy_words[ring][word] == 0;
        request_data[ring] = mem[ring][word];
      end
    end
  endtask

  // the grant is sampled with this cycle's request, before the edge
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int ring = 0; ring < R; ring++) begin
        if (tree_ring_read[ring] && rtn_ring_grant[ring]) begin
          check_pending[ring] = 1;
          check_known[ring] = request_known[ring];
          check_data[ring] = request_data[ring];
          if (fill_read_word[ring] >= 0) begin
            fill_reads_checked++;
            fill_read_word[ring] = -1;
          end
        end else if (tree_ring_read[ring]) begin
          refusals++;
          if (cycle - last_beat_cycle[ring] > 3)
            fail($sformatf("ring %0d read refused with no beat for the ring", ring));
        end else if (rtn_ring_grant[ring]) begin
          fail($sformatf("ring %0d granted with no read", ring));
        end
      end
    end
  end

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      fail("cycle watchdog expired");
      finish_test();
    end
    // job_stop holds for the whole cycle, so it changes before the outputs are looked at
    if (stop_request) begin
      stop_request = 0;
      job_stop = 1'b1;
      stops++;
      for (int tag = 0; tag < TAGS; tag++) begin
        if (bursts[tag].live && bursts[tag].beat_cycle >= cycle - 3) begin
          bursts[tag].loose = 1;
          if (bursts[tag].sent == bursts[tag].len && bursts[tag].clean && !bursts[tag].filled)
            fills_expected--;
        end
      end
      #0;
    end
    observe();
    drive_idle();
    if (issue && chance(p_ar)) issue_ar();
    if (!quiet) begin
      if (issue && chance(p_route)) send_routed_beat();
      else if (chance(p_beat)) send_row_beat();
    end
    drive_reads();
  endtask

  task automatic drain();
    issue = 0;
    while (outstanding > 0) step();
    repeat (6) step();
  endtask

  // Stop: the outstanding bursts return and the next job starts. Without a quiet
  // window a beat sent just before job_stop rises may or may not be written, so its
  // burst may or may not be filled, and its words are not checked afterwards.
  task automatic stop_job(bit quiet_window);
    if (quiet_window) begin
      quiet = 1;
      repeat (3) step();
      quiet = 0;
    end
    stop_request = 1;
    step();
    drain();
    @(negedge clk);
    cycle++;
    observe();
    drive_idle();
    job_start = 1'b1;
    job_stop = 1'b0;
    drive_reads();
    issue = 1;
  endtask

  task automatic traffic(int cycles, int stop_every);
    issue = 1;
    for (int count = 0; count < cycles; count++) begin
      step();
      if (stop_every > 0 && count % stop_every == stop_every - 1) stop_job(chance(50));
    end
    drain();
  endtask

  task automatic finish_test();
    if (outstanding != 0) fail($sformatf("%0d bursts never freed", outstanding));
    if (bursts_freed != bursts_issued)
      fail($sformatf("%0d bursts issued, %0d freed", bursts_issued, bursts_freed));
    if (fills_seen != fills_expected)
      fail($sformatf("%0d fill notices, expected %0d", fills_seen, fills_expected));
    if (row_errors_seen != error_bursts)
      fail($sformatf("%0d row errors, expected %0d", row_errors_seen, error_bursts));
    if (desc_queue.size() != 0 || table_queue.size() != 0) fail("routed beats never passed on");
    if (reads_checked < 100) fail($sformatf("only %0d ring reads checked", reads_checked));
    if (fill_reads_checked < 10)
      fail($sformatf("only %0d reads of a filled slot", fill_reads_checked));
    $display("bursts %0d fills %0d error bursts %0d stops %0d reads %0d (after a fill %0d) refused %0d routed %0d",
             bursts_issued, fills_seen, error_bursts, stops, reads_checked, fill_reads_checked,
             refusals, routed_checked);
    if (errors == 0) $display("TEST %s PASS", test_name);
    else $display("TEST %s FAIL: %0d errors", test_name, errors);
    $finish;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    job_stop = 1'b0;
    issue = 0;
    quiet = 0;
    stop_request = 0;
    drive_idle();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    p_ar = 30;
    p_beat = 80;
    p_route = 5;
    p_read = 30;
    p_error = 0;
    ring_span = R;
    reset_dut(4);

    case (test_name)
      "basic": traffic(4000, 0);
      "contention": begin
        ring_span = 2;
        p_read = 90;
        p_ar = 60;
        p_beat = 95;
        traffic(4000, 0);
      end
      "error": begin
        p_error = 30;
        traffic(4000, 0);
      end
      "stop": begin
        p_error = 10;
        traffic(4000, 250);
      end
      "reset": begin
        traffic(1500, 0);
        issue = 1;
        repeat (200) step();
        reset_dut(3);
        bursts_issued = bursts_freed;
        fills_expected = fills_seen;
        error_bursts = row_errors_seen;
        traffic(1500, 0);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end
endmodule

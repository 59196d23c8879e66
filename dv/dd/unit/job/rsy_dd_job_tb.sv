module rsy_dd_job_tb;
  `include "rsy_dd_params.vh"

  localparam int AW = RSY_DD_AXI_AW;
  localparam int DW = RSY_DD_AXI_DW;
  localparam int BEATS = RSY_DD_DESC_BEATS;
  localparam int S = RSY_DD_BEAT_S16;
  localparam int LOG2R = RSY_DD_LOG2R;
  localparam int C_MAX = RSY_DD_C_LOG2_MAX;
  localparam longint LEN_MAX = 64'd1 << RSY_DD_LEN_LOG2_MAX;
  localparam longint NONE = 64'h7fff_ffff_ffff_ffff;
  localparam int ST_OK = 0;
  localparam int ST_INVALID = 1;
  localparam int ST_RANGE = 2;
  localparam int ST_READ_ERROR = 3;
  localparam int ST_WRITE_ERROR = 4;
  localparam int ST_ABORTED = 5;

  typedef logic [511:0] desc_t;

  typedef struct {
    longint in_base;
    longint out_base;
    longint table_base;
    longint in_pitch;
    longint out_pitch;
    longint len;
    longint tout;
    int c;
    int s;
    int k;
    int shift;
    bit narrow;
    bit use_table;
    longint tag;
  } fields_t;

  typedef enum int {
    EV_ROW,
    EV_TABLE,
    EV_RANGE,
    EV_WRITE
  } event_kind_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // unit ports
  logic regs_enable;
  logic regs_abort;
  logic regs_enable_set;
  logic regs_enable_clear;
  logic regs_ring_write;
  logic regs_tail_write;
  logic [AW-1:0] regs_desc_base;
  logic [RSY_DD_DSIZE_W-1:0] regs_desc_size;
  logic [RSY_DD_DPTR_W-1:0] regs_desc_tail;
  logic fetch_desc_ack;
  logic rtn_desc_valid;
  logic [DW-1:0] rtn_desc_data;
  logic [1:0] rtn_desc_resp;
  logic rtn_desc_last;
  logic fetch_range;
  logic fetch_table_error;
  logic fetch_rows_idle;
  logic fetch_idle;
  logic rtn_row_error;
  logic out_write_error;
  logic out_record_offer;
  logic out_done;
  logic [1:0] out_done_resp;
  logic out_writes_idle;
  logic [RSY_DD_DPTR_W-1:0] job_head;
  logic job_busy;
  logic job_abort_done;
  logic job_halt_desc;
  logic job_halt_completion;
  logic job_ev_done;
  logic job_ev_error;
  logic job_ev_halt;
  logic job_ev_abort_done;
  logic job_ev_read_error;
  logic job_ev_write_error;
  logic job_start;
  logic job_active;
  logic job_invalid;
  logic job_stop;
  logic [RSY_DD_STATUS_W-1:0] job_status;
  logic [AW-1:0] job_in_base;
  logic [AW-1:0] job_out_base;
  logic [AW-1:0] job_table_base;
  logic [RSY_DD_PITCH_W-1:0] job_in_pitch;
  logic [RSY_DD_PITCH_W-1:0] job_out_pitch;
  logic [RSY_DD_LEN_W-1:0] job_len;
  logic [RSY_DD_LEN_W-1:0] job_tout;
  logic [3:0] job_c;
  logic [3:0] job_s;
  logic [RSY_DD_K_W-1:0] job_k;
  logic [RSY_DD_SHIFT_W-1:0] job_shift;
  logic job_narrow;
  logic job_table;
  logic [RSY_DD_JTAG_W-1:0] job_tag;
  logic [AW-1:0] job_desc_addr;
  logic job_next_table;
  logic [AW-1:0] job_next_table_base;
  logic [3:0] job_next_c;
  logic job_next_discard;
  logic job_next_wait;
  logic job_desc_req;
  logic [AW-1:0] job_desc_addr_req;

  always #1 clk = !clk;

  rsy_dd_job u_job (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_enable        (regs_enable),
    .regs_abort         (regs_abort),
    .regs_enable_set    (regs_enable_set),
    .regs_enable_clear  (regs_enable_clear),
    .regs_ring_write    (regs_ring_write),
    .regs_tail_write    (regs_tail_write),
    .regs_desc_base     (regs_desc_base),
    .regs_desc_size     (regs_desc_size),
    .regs_desc_tail     (regs_desc_tail),
    .fetch_desc_ack     (fetch_desc_ack),
    .rtn_desc_valid     (rtn_desc_valid),
    .rtn_desc_data      (rtn_desc_data),
    .rtn_desc_resp      (rtn_desc_resp),
    .rtn_desc_last      (rtn_desc_last),
    .fetch_range        (fetch_range),
    .fetch_table_error  (fetch_table_error),
    .fetch_rows_idle    (fetch_rows_idle),
    .fetch_idle         (fetch_idle),
    .rtn_row_error      (rtn_row_error),
    .out_write_error    (out_write_error),
    .out_record_offer   (out_record_offer),
    .out_done           (out_done),
    .out_done_resp      (out_done_resp),
    .out_writes_idle    (out_writes_idle),
    .job_head           (job_head),
    .job_busy           (job_busy),
    .job_abort_done     (job_abort_done),
    .job_halt_desc      (job_halt_desc),
    .job_halt_completion(job_halt_completion),
    .job_ev_done        (job_ev_done),
    .job_ev_error       (job_ev_error),
    .job_ev_halt        (job_ev_halt),
    .job_ev_abort_done  (job_ev_abort_done),
    .job_ev_read_error  (job_ev_read_error),
    .job_ev_write_error (job_ev_write_error),
    .job_start          (job_start),
    .job_active         (job_active),
    .job_invalid        (job_invalid),
    .job_stop           (job_stop),
    .job_status         (job_status),
    .job_in_base        (job_in_base),
    .job_out_base       (job_out_base),
    .job_table_base     (job_table_base),
    .job_in_pitch       (job_in_pitch),
    .job_out_pitch      (job_out_pitch),
    .job_len            (job_len),
    .job_tout           (job_tout),
    .job_c              (job_c),
    .job_s              (job_s),
    .job_k              (job_k),
    .job_shift          (job_shift),
    .job_narrow         (job_narrow),
    .job_table          (job_table),
    .job_tag            (job_tag),
    .job_desc_addr      (job_desc_addr),
    .job_next_table     (job_next_table),
    .job_next_table_base(job_next_table_base),
    .job_next_c         (job_next_c),
    .job_next_discard   (job_next_discard),
    .job_next_wait      (job_next_wait),
    .job_desc_req       (job_desc_req),
    .job_desc_addr_req  (job_desc_addr_req)
  );

  // descriptor encoding and the twelve validity rules
  function automatic int rnd(int low, int high);
    return int'($urandom_range(high, low));
  endfunction

  function automatic longint ceil64(longint bytes);
    return ((bytes + 63) / 64) * 64;
  endfunction

  function automatic fields_t decode(desc_t desc);
    fields_t f;
    f.in_base = {desc[1*32+:8], desc[0*32+:32]};
    f.out_base = {desc[3*32+:8], desc[2*32+:32]};
    f.table_base = {desc[5*32+:8], desc[4*32+:32]};
    f.in_pitch = desc[6*32+:32];
    f.out_pitch = desc[7*32+:32];
    f.len = desc[8*32+:25];
    f.tout = desc[9*32+:25];
    f.c = desc[10*32+:4];
    f.s = desc[10*32+4+:4];
    f.k = desc[10*32+8+:3];
    f.shift = desc[10*32+12+:5];
    f.narrow = desc[10*32+20];
    f.use_table = desc[10*32+21];
    f.tag = desc[11*32+:32];
    return f;
  endfunction

  // reserved bits carry noise, which the unit must ignore
  function automatic desc_t encode(fields_t f);
    desc_t desc;
    for (int word = 0; word < 16; word++) desc[word*32+:32] = $urandom;
    desc[0*32+:32] = f.in_base[31:0];
    desc[1*32+:8] = f.in_base[39:32];
    desc[2*32+:32] = f.out_base[31:0];
    desc[3*32+:8] = f.out_base[39:32];
    desc[4*32+:32] = f.table_base[31:0];
    desc[5*32+:8] = f.table_base[39:32];
    desc[6*32+:32] = f.in_pitch[31:0];
    desc[7*32+:32] = f.out_pitch[31:0];
    desc[8*32+:25] = f.len[24:0];
    desc[9*32+:25] = f.tout[24:0];
    desc[10*32+:4] = 4'(f.c);
    desc[10*32+4+:4] = 4'(f.s);
    desc[10*32+8+:3] = 3'(f.k);
    desc[10*32+12+:5] = 5'(f.shift);
    desc[10*32+20] = f.narrow;
    desc[10*32+21] = f.use_table;
    desc[11*32+:32] = f.tag[31:0];
    return desc;
  endfunction

  // bit r set when rule r fails
  function automatic int failed_rules(desc_t desc);
    fields_t f = decode(desc);
    longint bytes_per_sample = f.narrow ? 1 : 2;
    int fails = 0;
    if (f.in_base % 64 != 0 || f.out_base % 64 != 0 || (f.use_table && f.table_base % 64 != 0))
      fails |= 1 << 1;
    if (f.in_pitch % 64 != 0 || f.out_pitch % 64 != 0) fails |= 1 << 2;
    if (f.c < LOG2R || f.c > C_MAX) fails |= 1 << 3;
    if (f.k < 1 || f.k > LOG2R) fails |= 1 << 4;
    if (f.s + f.k > f.c) fails |= 1 << 5;
    if (f.shift > 15) fails |= 1 << 6;
    if (f.use_table && f.s != 0) fails |= 1 << 7;
    if (f.tout == 0 || f.tout % S != 0) fails |= 1 << 8;
    if (f.len < 1 || f.len > LEN_MAX) fails |= 1 << 9;
    if (f.tout + ((64'd1 << f.k) - 1) * (64'd1 << f.s) > f.len) fails |= 1 << 10;
    if (ceil64(f.len * bytes_per_sample) > f.in_pitch) fails |= 1 << 11;
    if (2 * f.tout > f.out_pitch) fails |= 1 << 12;
    return fails;
  endfunction

  function automatic longint span(fields_t f);
    return ((64'd1 << f.k) - 1) * (64'd1 << f.s);
  endfunction

  function automatic longint base40();
    return {$urandom_range(255, 0), $urandom, 6'd0} & 64'hff_ffff_ffc0;
  endfunction

  // a valid descriptor, with its lengths and pitches tight when tight is set
  function automatic fields_t make_valid(bit tight);
    fields_t f;
    f.c = rnd(LOG2R, C_MAX);
    f.k = rnd(1, LOG2R);
    f.s = rnd(0, f.c - f.k);
    f.use_table = (f.s == 0) && rnd(0, 1);
    f.shift = rnd(0, 15);
    f.narrow = rnd(0, 1);
    f.tout = S * rnd(1, 16);
    f.len = f.tout + span(f) + (tight ? 0 : rnd(0, 3) * rnd(0, 300));
    if (rnd(0, 15) == 0) f.len = LEN_MAX - (tight ? 0 : rnd(0, 100));
    f.in_pitch = ceil64(f.len * (f.narrow ? 1 : 2)) + (tight ? 0 : 64 * rnd(0, 3));
    f.out_pitch = ceil64(2 * f.tout) + (tight ? 0 : 64 * rnd(0, 2));
    f.in_base = base40();
    f.out_base = base40();
    f.table_base = base40();
    if (!f.use_table && rnd(0, 3) == 0) f.table_base += rnd(1, 63);
    f.tag = $urandom;
    return f;
  endfunction

  // break one rule at its boundary
  function automatic fields_t break_rule(fields_t f, int rule);
    case (rule)
      1: begin
        case (rnd(0, 2))
          0: f.in_base += rnd(1, 63);
          1: f.out_base += rnd(1, 63);
          default: begin
            f.s = 0;
            f.use_table = 1;
            f.table_base = base40() + rnd(1, 63);
          end
        endcase
      end
      2: if (rnd(0, 1)) f.in_pitch += rnd(1, 63);
         else f.out_pitch += rnd(1, 63);
      3: f.c = rnd(0, 1) ? LOG2R - 1 : rnd(C_MAX + 1, 15);
      4: f.k = rnd(0, 1) ? 0 : rnd(LOG2R + 1, 7);
      5: begin
        f.use_table = 0;
        f.s = f.c - f.k + 1;
        f.len = LEN_MAX;
        f.in_pitch = ceil64(f.len * 2);
      end
      6: f.shift = rnd(16, 31);
      7: begin
        f.use_table = 1;
        f.s = 1;
      end
      8: begin
        f.tout = rnd(0, 1) ? 0 : f.tout + rnd(1, S - 1);
        f.len = f.tout + span(f);
        f.in_pitch = ceil64(f.len * 2);
        f.out_pitch = ceil64(2 * f.tout);
      end
      9: begin
        f.len = rnd(0, 1) ? 0 : LEN_MAX + 1;
        f.in_pitch = ceil64(f.len * 2);
      end
      10: begin
        f.len = f.tout + span(f) - 1;
        f.in_pitch = ceil64(f.len * 2);
      end
      11: f.in_pitch = ceil64(f.len * (f.narrow ? 1 : 2)) - 64;
      12: begin
        if (f.tout < 64) begin
          f.tout = 4 * S;
          f.len = f.tout + span(f);
          f.in_pitch = ceil64(f.len * 2);
        end
        f.out_pitch = ceil64(2 * f.tout) - 64;
      end
      default: ;
    endcase
    return f;
  endfunction

  // test control
  string test_name;
  int seed;
  int errors;
  longint cyc;
  int ring_size;
  longint ring_base;
  desc_t descs[$];
  bit desc_expect_valid[$];
  bit desc_ran[$];
  int desc_break[$];
  desc_t slot_mem[1 << 15];
  int posted;
  int started;
  int finished;
  bit stop_posting;
  bit sw_enable;
  bit ring_write_request;

  // knobs per test
  int event_percent;
  int abort_percent;
  int stale_percent;
  int done_error_percent;
  int disable_per_mille;
  int stall_percent;
  int enable_in_abort_percent;
  int pull_per_mille;

  // cases that each test must reach
  int seen_status[8];
  int seen_abort_kept;
  int seen_abort_taken;
  int seen_abort_late;
  int seen_discard;
  int seen_stale;
  int seen_stale_error;
  int seen_cut_error;
  int seen_abort_enabled;
  int seen_rewrite_clear;
  int seen_withdraw;
  int seen_taken_withdrawn;
  int seen_halt_desc;
  int seen_halt_completion;
  int seen_ring_write;
  int seen_gap_checks;
  int seen_clear_race;
  int max_gap;
  int seen_preview;
  int seen_pull;
  int seen_pull_request;
  int seen_pull_read;
  int seen_pull_discard;
  int seen_pull_rewritten;

  // descriptor reads
  int load_wait;
  bit req_taken;
  longint offer_end;
  logic [AW-1:0] taken_addr;
  longint ack_at;
  bit read_live;
  bit read_error_next;
  longint read_due;
  int read_beat;
  int read_error_beat;
  logic [1:0] read_error_resp;
  desc_t read_data;
  int read_index;
  bit read_stale;
  bit request_stale;
  longint read_end_cycle;
  int read_end_index;
  bit read_end_ok;
  bit read_end_stale;
  bit read_end_cut;
  bit cut_error_next;
  bit read_end_error;

  // table preview and row reads
  longint table_until;
  bit next_table_seen;
  longint reads_until;
  longint writes_until;

  // running job as the out unit sees it
  bit run_live;
  int run_index;
  bit run_invalid;
  longint work_end;
  longint offer_cycle;
  longint done_cycle;
  bit done_error;
  longint ev_cycle[4];
  longint abort_cycle;
  int recorded_status;
  bit stop_seen;
  longint pending_done_check;
  int pending_status;
  bit pending_error;
  int pending_head;

  // abort, enable and start gap
  bit abort_live;
  longint abort_at;
  int idle_run;
  longint reenable_at;
  longint rewrite_at;
  longint disable_from;
  longint disable_until;
  bit expect_discard;
  longint gap_deadline;
  longint last_done;

  // values of the previous cycle
  bit prev_req;
  bit prev_ack;
  bit prev_stop;
  bit prev_enable;
  bit prev_halted;
  bit prev_abort;
  bit prev_ring_write;
  bit prev_abort_done;
  bit prev_enable_set;
  bit prev_enable_clear;
  bit prev_next_wait;
  bit prev_idle;
  bit prev_halt_desc;
  bit prev_halt_completion;

  // DESC_TAIL written back: the pulled tail applies from pull_at to unpull_at - 1
  longint pull_at;
  longint unpull_at;
  int pull_value;
  bit prev_pull;
  int tail_prev;

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cyc, text);
  endtask

  function automatic longint slot_addr(int index);
    return ring_base + 64 * (index % (1 << ring_size));
  endfunction

  // abort by two cycles after regs_abort, the other events from their own cycle
  function automatic int expected_status(longint at, bit with_current);
    longint limit = with_current ? at + 1 : at;
    if (abort_cycle != NONE && abort_cycle + 2 <= at) return ST_ABORTED;
    if (run_invalid) return ST_INVALID;
    if (ev_cycle[EV_ROW] < limit || ev_cycle[EV_TABLE] < limit) return ST_READ_ERROR;
    if (ev_cycle[EV_RANGE] < limit) return ST_RANGE;
    if (ev_cycle[EV_WRITE] < limit) return ST_WRITE_ERROR;
    return ST_OK;
  endfunction

  function automatic longint first_stop();
    longint first = NONE;
    // a table error stops the job in its own cycle, the others a cycle later
    for (int kind = 0; kind < 4; kind++) begin
      longint delay = kind == EV_TABLE ? 0 : 1;
      if (ev_cycle[kind] != NONE && ev_cycle[kind] + delay < first) first = ev_cycle[kind] + delay;
    end
    if (abort_cycle != NONE && abort_cycle + 2 < first) first = abort_cycle + 2;
    return first;
  endfunction

  // the 16-bit posted window of the tail
  function automatic bit posted16(int tail, int index);
    return ((tail - index - 1) & 32'hffff) < (1 << ring_size);
  endfunction

  function automatic bit pulled_in(longint at);
    return pull_at != NONE && at >= pull_at && at < unpull_at;
  endfunction

  // the next descriptor has been read and has had time to be validated
  function automatic bit held_for_sure(longint at);
    return read_end_ok && read_end_index == started && read_end_cycle + 6 <= at;
  endfunction

  task automatic post_descriptors();
    while (!stop_posting && posted < descs.size() && posted - int'(job_head) < (1 << ring_size)) begin
      slot_mem[posted%(1<<ring_size)] = descs[posted];
      posted++;
    end
  endtask

  task automatic add_descriptor(fields_t f, int intended_break);
    desc_t desc = encode(f);
    descs.push_back(desc);
    desc_expect_valid.push_back(failed_rules(desc) == 0);
    desc_break.push_back(intended_break);
    desc_ran.push_back(1'b0);
  endtask

  task automatic add_random(int count, int invalid_percent);
    for (int n = 0; n < count; n++) begin
      fields_t f = make_valid(rnd(0, 3) == 0);
      int rule = 0;
      if (rnd(1, 100) <= invalid_percent) begin
        rule = rnd(1, 12);
        f = break_rule(f, rule);
      end
      add_descriptor(f, rule);
    end
  endtask

  // every rule broken at its boundary, and valid vectors at the edges
  task automatic add_rule_vectors();
    for (int rule = 1; rule <= 12; rule++) begin
      for (int rep = 0; rep < 3; rep++) begin
        add_descriptor(break_rule(make_valid(1'b1), rule), rule);
        add_descriptor(make_valid(1'b1), 0);
      end
    end
    for (int n = 0; n < 20; n++) begin
      fields_t f = make_valid(1'b1);
      case (n % 5)
        0: begin
          f.c = LOG2R;
          f.k = LOG2R;
          f.s = 0;
        end
        1: begin
          f.c = C_MAX;
          f.k = 1;
          f.s = C_MAX - 1;
          f.use_table = 0;
        end
        2: f.shift = 15;
        3: f.len = LEN_MAX;
        default: ;
      endcase
      if (f.len < f.tout + span(f)) f.len = f.tout + span(f);
      if (f.len > LEN_MAX) f.tout = S;
      f.in_pitch = ceil64(f.len * (f.narrow ? 1 : 2));
      add_descriptor(f, 0);
    end
  endtask

  task automatic start_ring(int size);
    ring_size = size;
    ring_base = base40();
    descs.delete();
    desc_expect_valid.delete();
    desc_break.delete();
    desc_ran.delete();
    posted = 0;
    started = 0;
    finished = 0;
    read_end_ok = 1'b0;
  endtask

  // the vectors must be what they were built to be
  task automatic check_vectors();
    foreach (descs[n]) begin
      int fails = failed_rules(descs[n]);
      if (desc_break[n] != 0 && !fails[desc_break[n]])
        fail($sformatf("vector %0d was built to break rule %0d but passes it", n, desc_break[n]));
      if (desc_break[n] == 0 && fails != 0)
        fail($sformatf("vector %0d was built valid but fails rules %b", n, fails));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      model_cycle();
      cyc++;
    end
    if (cyc > 400000) begin
      fail("cycle watchdog");
      $fatal(1, "TEST %s FAIL: %0d errors", test_name, errors);
    end
  end

  // one cycle of the regs, fetch, rtn and out units around the job unit
  task automatic model_cycle();
    longint now = cyc;
    longint next = cyc + 1;
    fields_t f;
    int expected;
    bit idle_now;
    bit halted = job_halt_desc || job_halt_completion;
    bit disabled;
    bit ring_writing;
    logic [RSY_DD_DPTR_W-1:0] tail_next;

    idle_now = !job_active && !job_desc_req && !read_live && (read_end_cycle == NONE || read_end_cycle < now)
        && fetch_idle && out_writes_idle;

    regs_abort <= 1'b0;
    regs_ring_write <= 1'b0;
    fetch_desc_ack <= 1'b0;
    rtn_desc_valid <= 1'b0;
    rtn_desc_last <= 1'b0;
    rtn_desc_resp <= 2'b00;
    fetch_range <= 1'b0;
    fetch_table_error <= 1'b0;
    rtn_row_error <= 1'b0;
    out_write_error <= 1'b0;
    out_record_offer <= 1'b0;
    out_done <= 1'b0;
    out_done_resp <= 2'b00;

    // The fetch takes a request into its AR register after load_wait cycles, as a
    // stalled AR channel would, and offers it until it is accepted ack_wait cycles
    // later. A request not yet taken can be withdrawn, a taken one is always accepted.
    if (job_desc_req && !prev_req) begin
      if (!posted16(tail_prev, started))
        fail($sformatf("descriptor %0d requested while DESC_TAIL %0d does not post it", started, tail_prev));
      if (!prev_enable) fail("descriptor read requested while disabled");
      if (prev_halted) fail("descriptor read requested while halted");
      if (abort_live && !regs_abort) fail("descriptor read requested during an abort");
      if (!req_taken)
        load_wait = (rnd(1, 100) <= stall_percent) ? rnd(1, 40) : ((rnd(0, 3) == 0) ? rnd(1, 4) : 0);
    end
    if (prev_req && !job_desc_req && !prev_ack) begin
      if (!prev_stop) fail("descriptor request withdrawn while fetching was allowed");
      if (req_taken) seen_taken_withdrawn++;
      else seen_withdraw++;
    end
    if (job_desc_req && prev_stop && !prev_ack) fail("descriptor request not withdrawn when fetching stopped");
    if (job_desc_req && req_taken && job_desc_addr_req != taken_addr)
      fail("descriptor request made again for another slot while a read was offered");
    if (job_desc_req && !req_taken && !fetch_desc_ack) begin
      if (load_wait == 0) begin
        longint want = slot_addr(started);
        if (job_desc_addr_req != AW'(want))
          fail($sformatf("descriptor %0d read at %h, expected %h", started, job_desc_addr_req, want));
        req_taken = 1'b1;
        taken_addr = job_desc_addr_req;
        ack_at = next + ((rnd(0, 3) == 0) ? rnd(1, 4) : 0);
        if (rnd(1, 100) <= stall_percent) ack_at = next + rnd(1, 30);
        offer_end = ack_at;
      end else begin
        load_wait--;
      end
    end

    // an abort or the tail moved back drops the read in flight and the one offered
    if (regs_abort || pull_at == now) begin
      if (read_live) read_stale = 1'b1;
      if (req_taken || fetch_desc_ack) request_stale = 1'b1;
    end
    if (pull_at == now) begin
      if (job_desc_req && !req_taken && !fetch_desc_ack) seen_pull_request++;
      if (read_live || req_taken || fetch_desc_ack) seen_pull_read++;
    end

    if (fetch_desc_ack) begin
      if (read_live) fail("second descriptor read outstanding");
      read_live = 1'b1;
      read_stale = request_stale;
      request_stale = 1'b0;
      read_index = started;
      read_data = slot_mem[int'((taken_addr - AW'(ring_base)) / 64) % (1 << 15)];
      read_due = next + rnd(2, 20);
      read_beat = 0;
      read_error_beat = -1;
      if (read_error_next) begin
        read_error_next = 1'b0;
        read_error_beat = rnd(0, BEATS - 1);
        read_error_resp = rnd(0, 1) ? RSY_DD_RESP_SLVERR : RSY_DD_RESP_DECERR;
      end
      if (rnd(1, 100) <= stale_percent && !abort_live && abort_at == NONE) begin
        // the last beat comes after the abort, as one in its cycle still halts on an error
        abort_at = next + rnd(0, 2);
        if (read_due <= abort_at) read_due = abort_at + 1;
        if (rnd(0, 1)) begin
          read_error_beat = rnd(0, BEATS - 1);
          read_error_resp = RSY_DD_RESP_SLVERR;
        end
      end
    end
    if (req_taken && ack_at == next) begin
      fetch_desc_ack <= 1'b1;
      req_taken = 1'b0;
    end

    // descriptor beats
    if (read_live && next >= read_due) begin
      rtn_desc_valid <= 1'b1;
      rtn_desc_data <= read_data[read_beat*DW+:DW];
      rtn_desc_resp <= (read_beat == read_error_beat) ? read_error_resp : 2'b00;
      rtn_desc_last <= (read_beat == BEATS - 1);
      if (read_beat == BEATS - 1 && cut_error_next && !abort_live && abort_at == NONE) begin
        cut_error_next = 1'b0;
        abort_at = next;
        rtn_desc_resp <= RSY_DD_RESP_SLVERR;
        read_error_beat = read_beat;
        read_error_resp = RSY_DD_RESP_SLVERR;
      end
      if (read_beat == BEATS - 1) begin
        read_live = 1'b0;
        read_end_cycle = next;
        read_end_index = read_index;
        // an abort in the cycle of the last beat drops the descriptor but keeps its error
        read_end_stale = read_stale;
        read_end_cut = abort_at == next && !abort_live || pull_at == next;
        read_end_error = read_error_beat >= 0;
        read_end_ok = !read_end_error && !read_end_stale && !read_end_cut;
        if (read_end_cut && read_end_error) seen_cut_error++;
        if (read_end_stale || read_end_cut) begin
          seen_stale++;
          if (read_end_error) seen_stale_error++;
        end
      end else begin
        read_beat++;
        read_due = next + rnd(0, 2);
      end
    end

    // descriptor halt
    if (job_halt_desc && !prev_halt_desc) begin
      seen_halt_desc++;
      if (read_end_cycle != now - 1 || !read_end_error || read_end_stale)
        fail("descriptor halt without an error response on a live read");
      if (!job_ev_halt) fail("descriptor halt without its event");
    end
    if (!job_halt_desc && read_end_cycle == now - 1 && read_end_error && !read_end_stale && !prev_ring_write)
      fail("error response on a descriptor read did not halt the ring");

    // preview of the held descriptor, which a ring write is about to drop
    if (job_next_table && (ring_write_request || regs_ring_write)) begin
      next_table_seen = 1'b1;
    end else if (job_next_table) begin
      if (started >= descs.size()) begin
        fail("preview shown with no descriptor left");
      end else begin
        fields_t held = decode(descs[started]);
        if (!desc_expect_valid[started] || !held.use_table)
          fail($sformatf("preview shown for descriptor %0d, which is invalid or has no table", started));
        if (job_next_table_base != AW'(held.table_base) || job_next_c != 4'(held.c))
          fail("preview fields differ from the held descriptor");
      end
      if (!next_table_seen) begin
        next_table_seen = 1'b1;
        seen_preview++;
        table_until = next + rnd(1, 12);
      end
    end else if (held_for_sure(now) && desc_expect_valid[started] && decode(descs[started]).use_table
                 && !job_start && !prev_abort && !prev_ring_write) begin
      fail($sformatf("held descriptor %0d with a table is not previewed", started));
    end
    if (job_start || job_next_discard) next_table_seen = 1'b0;
    if (job_next_discard) begin
      seen_discard++;
      if (prev_pull) seen_pull_discard++;
      if (!prev_abort && !prev_ring_write && !prev_pull)
        fail("held descriptor discarded without an abort or a withdrawal");
      if (!prev_next_wait) fail("held descriptor discarded while its table read did not wait");
    end
    if (expect_discard && !job_next_discard) fail("held descriptor not discarded by the abort");
    expect_discard = 1'b0;

    // job start
    if (job_start) begin
      if (started >= posted || !posted16(tail_prev, started)) begin
        fail($sformatf("job %0d started past DESC_TAIL %0d", started, tail_prev));
      end else begin
        f = decode(descs[started]);
        if (job_invalid !== !desc_expect_valid[started])
          fail($sformatf("descriptor %0d: invalid is %b, rules failed %b", started, job_invalid,
                         failed_rules(descs[started])));
        if (job_in_base != AW'(f.in_base) || job_out_base != AW'(f.out_base)
            || job_table_base != AW'(f.table_base) || job_in_pitch != 32'(f.in_pitch)
            || job_out_pitch != 32'(f.out_pitch) || job_len != 25'(f.len) || job_tout != 25'(f.tout)
            || job_c != 4'(f.c) || job_s != 4'(f.s) || job_k != 3'(f.k)
            || job_shift != 4'(f.shift) || job_narrow != f.narrow || job_table != f.use_table
            || job_tag != 32'(f.tag))
          fail($sformatf("descriptor %0d: running job fields differ from the descriptor", started));
        if (job_desc_addr != AW'(slot_addr(started)))
          fail($sformatf("descriptor %0d: slot address %h", started, job_desc_addr));
        desc_ran[started] = 1'b1;
      end
      if (prev_halted) fail("job started while halted");
      if (prev_enable_clear) fail("job started after the PREADY cycle of a write clearing ENABLE");
      if (abort_live) fail("job started during an abort");
      if (run_live) fail("job started while one runs");
      if (gap_deadline != NONE) begin
        if (now - last_done > max_gap) max_gap = int'(now - last_done);
        seen_gap_checks++;
        gap_deadline = NONE;
      end
      run_live = 1'b1;
      run_index = started;
      run_invalid = job_invalid;
      started++;
      stop_seen = 1'b0;
      offer_cycle = NONE;
      done_cycle = NONE;
      done_error = rnd(1, 100) <= done_error_percent;
      abort_cycle = NONE;
      for (int kind = 0; kind < 4; kind++) ev_cycle[kind] = NONE;
      if (run_invalid) begin
        work_end = now + rnd(1, 4);
        reads_until = now;
      end else begin
        work_end = now + rnd(4, 40);
        reads_until = work_end - rnd(0, 3);
        if (rnd(1, 100) <= event_percent) begin
          int events = rnd(1, 3);
          for (int n = 0; n < events; n++) ev_cycle[rnd(0, 3)] = now + rnd(1, int'(work_end - now));
        end
      end
      writes_until = work_end;
      if (rnd(1, 100) <= abort_percent && !abort_live && abort_at == NONE)
        abort_at = work_end + 3 - rnd(0, 11);
      if (abort_at != NONE && abort_at <= now) abort_at = now + 1;
    end
    // the tail moved back: what is in flight for the next descriptor is dropped, and its
    // slot is written again with another descriptor that a stale read must not show
    if (pull_at == now) begin
      seen_pull++;
      expect_discard = held_for_sure(now);
      read_end_ok = 1'b0;
      if (started < posted && !posted16(regs_desc_tail, started)) begin
        int rule = (rnd(1, 100) <= 20) ? rnd(1, 12) : 0;
        fields_t fresh = make_valid(rnd(0, 3) == 0);
        if (rule != 0) fresh = break_rule(fresh, rule);
        descs[started] = encode(fresh);
        desc_expect_valid[started] = failed_rules(descs[started]) == 0;
        desc_break[started] = rule;
        slot_mem[started%(1<<ring_size)] = descs[started];
        seen_pull_rewritten++;
      end
    end
    if (pull_at != NONE && now >= unpull_at) pull_at = NONE;
    if (pull_at == NONE && pull_per_mille != 0 && !ring_write_request && rnd(1, 1000) <= pull_per_mille) begin
      pull_at = next;
      unpull_at = next + rnd(3, 60);
      case (rnd(0, 3))
        0: pull_value = started;
        1: pull_value = started - rnd(1, 3);
        2: pull_value = started - rnd(1, 65535 - (1 << ring_size));
        default: pull_value = started + (1 << ring_size) + rnd(2, 1000);
      endcase
    end

    if (gap_deadline != NONE && (!regs_enable || abort_live || pulled_in(now) || pulled_in(next)))
      gap_deadline = NONE;
    if (gap_deadline != NONE && now >= gap_deadline) begin
      fail($sformatf("next job not started within 4 cycles of the completion in cycle %0d", last_done));
      gap_deadline = NONE;
    end

    // status and stop of the running job
    if (run_live && offer_cycle == NONE) begin
      if (job_status != expected_status(now, 1'b1) && job_status != expected_status(now, 1'b0))
        fail($sformatf("job %0d status %0d, expected %0d", run_index, job_status,
                       expected_status(now, 1'b0)));
      if ((now >= first_stop()) != job_stop) fail($sformatf("job %0d stop is %b", run_index, job_stop));
    end
    if (run_live && job_stop && !stop_seen) begin
      stop_seen = 1'b1;
      if (reads_until > now + 2) reads_until = now + rnd(0, 2);
      if (work_end > now + 3) work_end = now + rnd(0, 3);
      writes_until = work_end;
    end

    // record offer and completion
    if (run_live && out_record_offer) begin
      expected = expected_status(now, 1'b0);
      recorded_status = job_status;
      if (job_status != expected)
        fail($sformatf("job %0d recorded status %0d, expected %0d", run_index, job_status, expected));
      seen_status[job_status]++;
      if (abort_cycle != NONE) begin
        if (job_status == ST_ABORTED) seen_abort_taken++;
        else seen_abort_kept++;
      end
    end
    if (run_live && offer_cycle != NONE && now > offer_cycle && job_status != recorded_status)
      fail($sformatf("job %0d status changed after its record was offered", run_index));
    if (run_live && out_done) begin
      if (abort_cycle != NONE && abort_cycle > offer_cycle) seen_abort_late++;
      pending_done_check = next;
      pending_status = recorded_status;
      pending_error = done_error;
      pending_head = job_head;
      run_live = 1'b0;
      finished++;
      last_done = now;
      if (held_for_sure(now) && regs_enable && !halted && !done_error && !abort_live && abort_at == NONE)
        gap_deadline = now + 4;
      if (disable_per_mille != 0 && disable_until == NONE && sw_enable && !abort_live
          && rnd(1, 100) <= 25) begin
        disable_from = next + 1 + (rnd(0, 1) ? 0 : rnd(1, 3));
        disable_until = disable_from + rnd(5, 60);
      end
    end
    if (pending_done_check == now) begin
      pending_done_check = NONE;
      if (!job_ev_done) fail("no done event after the completion B");
      if (job_head != RSY_DD_DPTR_W'(pending_head + 1)) fail("head did not advance by one");
      if (job_ev_error != (pending_status != ST_OK)) fail("job error event wrong");
      if (job_ev_read_error != (pending_status == ST_READ_ERROR)) fail("read error event wrong");
      if (job_ev_write_error != (pending_status == ST_WRITE_ERROR)) fail("write error event wrong");
      if (job_ev_halt != pending_error || job_halt_completion != (pending_error || prev_halt_completion))
        fail("completion halt wrong");
      if (pending_error) seen_halt_completion++;
    end else if (job_ev_done) begin
      fail("done event without a completion B");
    end

    // the out unit and the row reads in the next cycle
    if (run_live) begin
      if (offer_cycle == NONE && next >= work_end && next > reads_until) begin
        out_record_offer <= 1'b1;
        offer_cycle = next;
        done_cycle = next + rnd(1, 12);
        writes_until = done_cycle;
        for (int kind = 0; kind < 4; kind++) if (ev_cycle[kind] >= offer_cycle) ev_cycle[kind] = NONE;
      end else if (offer_cycle == NONE) begin
        fetch_range <= (ev_cycle[EV_RANGE] == next);
        fetch_table_error <= (ev_cycle[EV_TABLE] == next);
        rtn_row_error <= (ev_cycle[EV_ROW] == next);
        out_write_error <= (ev_cycle[EV_WRITE] == next);
      end
      if (done_cycle == next) begin
        out_done <= 1'b1;
        out_done_resp <= done_error ? (rnd(0, 1) ? RSY_DD_RESP_SLVERR : RSY_DD_RESP_DECERR) : 2'b00;
      end
    end
    fetch_rows_idle <= !(run_live && !run_invalid && next <= reads_until);
    fetch_idle <= !(run_live && !run_invalid && next <= reads_until) && next > table_until
        && next > offer_end;
    out_writes_idle <= !(run_live && next <= writes_until);

    // abort
    if (regs_abort) begin
      abort_live = 1'b1;
      if (run_live) abort_cycle = now;
      expect_discard = held_for_sure(now);
      read_end_ok = 1'b0;
      idle_run = 0;
    end
    // STATUS.ABORT_DONE is set at the abort's end, whatever ENABLE holds, and cleared by an
    // ENABLE write once set, or by the next abort
    if (abort_live) begin
      if (job_ev_abort_done) begin
        if (!job_abort_done) fail("STATUS.ABORT_DONE not set at the abort's end");
        if (!prev_idle) fail("abort done while a job, a read or a write was outstanding");
        abort_live = 1'b0;
        if (!sw_enable) reenable_at = next + rnd(0, 20);
        else begin
          seen_abort_enabled++;
          rewrite_at = next + rnd(1, 20);
        end
      end else if (!regs_abort) begin
        idle_run = idle_now ? idle_run + 1 : 0;
        if (idle_run > 3) fail("abort not done with everything idle");
      end
    end else if (job_ev_abort_done) begin
      fail("stray abort done event");
    end
    if (job_abort_done && !prev_abort_done && !job_ev_abort_done) fail("abort done set without its event");
    if (prev_abort_done && !job_abort_done && !prev_enable_set && !prev_abort)
      fail("STATUS.ABORT_DONE cleared with no ENABLE write and no abort");
    if (prev_abort_done && prev_enable_set && job_abort_done)
      fail("STATUS.ABORT_DONE not cleared by an ENABLE write");
    if (prev_abort_done && prev_enable_set && !job_abort_done && abort_at == NONE && prev_enable)
      seen_rewrite_clear++;
    if (abort_at == next && !abort_live) begin
      regs_abort <= 1'b1;
      sw_enable = 1'b0;
      abort_at = NONE;
      if (rnd(1, 100) <= enable_in_abort_percent) reenable_at = next + rnd(1, 12);
    end
    if (reenable_at == next) begin
      sw_enable = 1'b1;
      reenable_at = NONE;
    end

    // Enable is dropped for a while now and then. The CTRL write that drops it has its
    // PREADY a cycle earlier, flagged by regs_enable_clear, as is the write of an abort
    // decided a cycle ahead.
    if (disable_until == NONE && sw_enable && !abort_live && rnd(1, 1000) <= disable_per_mille) begin
      disable_from = next + 1;
      disable_until = disable_from + rnd(5, 60);
    end
    if (disable_until != NONE && next >= disable_until) disable_until = NONE;
    disabled = disable_until != NONE && next >= disable_from;
    regs_enable_clear <= (disable_until != NONE && disable_from == next + 1)
        || (abort_at == next + 1 && !abort_live);
    if (regs_enable_clear && regs_enable && held_for_sure(now) && !job_active && !halted && !abort_live)
      seen_clear_race++;
    // every rise of ENABLE is a CTRL write, and ENABLE is now and then written again
    regs_enable_set <= sw_enable && !disabled && (!regs_enable || rewrite_at == next);
    if (rewrite_at == next) rewrite_at = NONE;
    regs_enable <= sw_enable && !disabled;

    // ring rewrite and descriptor posting, with DESC_TAIL now and then written unchanged
    ring_writing = ring_write_request;
    if (ring_write_request) begin
      regs_ring_write <= 1'b1;
      regs_desc_base <= AW'(ring_base);
      regs_desc_size <= 4'(ring_size);
      ring_write_request = 1'b0;
    end
    post_descriptors();
    tail_next = RSY_DD_DPTR_W'(pulled_in(next) ? pull_value : posted);
    regs_tail_write <= !ring_writing && (tail_next != regs_desc_tail || rnd(1, 100) <= 2);
    regs_desc_tail <= tail_next;

    prev_req = job_desc_req;
    prev_ack = fetch_desc_ack;
    // the job's own reasons to stop fetching, as seen in this cycle
    prev_stop = !regs_enable || halted || abort_live || regs_abort || regs_ring_write
        || (out_done && out_done_resp[1]) || !posted16(regs_desc_tail, started);
    prev_pull = pulled_in(now);
    tail_prev = regs_desc_tail;
    prev_enable = regs_enable;
    prev_halted = halted;
    prev_abort = regs_abort;
    prev_ring_write = regs_ring_write;
    prev_abort_done = job_abort_done;
    prev_enable_set = regs_enable_set;
    prev_enable_clear = regs_enable_clear;
    prev_next_wait = job_next_wait;
    prev_idle = idle_now;
    prev_halt_desc = job_halt_desc;
    prev_halt_completion = job_halt_completion;
  endtask

  // halt recovery: disable, wait for idle, rewrite the ring, enable
  task automatic rewrite_ring(int size, int count, int invalid_percent);
    int waited = 0;
    sw_enable = 1'b0;
    while (job_busy || job_active || regs_enable || abort_live) begin
      sw_enable = 1'b0;
      reenable_at = NONE;
      @(posedge clk);
      waited++;
      if (waited > 5000) begin
        fail("engine never went idle for the ring rewrite");
        return;
      end
    end
    @(posedge clk);
    stop_posting = 1'b1;
    start_ring(size);
    add_random(count, invalid_percent);
    ring_write_request = 1'b1;
    repeat (3) @(posedge clk);
    if (job_head != 0 || job_halt_desc || job_halt_completion) fail("ring write did not reset the ring");
    seen_ring_write++;
    stop_posting = 1'b0;
    sw_enable = 1'b1;
  endtask

  task automatic run_until_finished(longint limit, bit stop_at_halt);
    longint start = cyc;
    while (finished < descs.size()) begin
      @(posedge clk);
      if (cyc - start > limit) begin
        fail($sformatf("watchdog: %0d of %0d jobs finished", finished, descs.size()));
        return;
      end
      if (stop_at_halt && (job_halt_desc || job_halt_completion) && !run_live && !job_busy) return;
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cyc = 0;
    abort_at = NONE;
    reenable_at = NONE;
    rewrite_at = NONE;
    disable_from = NONE;
    disable_until = NONE;
    gap_deadline = NONE;
    pending_done_check = NONE;
    read_end_cycle = NONE;
    pull_at = NONE;
    unpull_at = NONE;
    offer_end = -1;
    offer_cycle = NONE;
    done_cycle = NONE;
    abort_cycle = NONE;
    regs_enable = 1'b0;
    regs_abort = 1'b0;
    regs_enable_set = 1'b0;
    regs_enable_clear = 1'b0;
    regs_ring_write = 1'b0;
    regs_tail_write = 1'b0;
    regs_desc_tail = '0;
    fetch_desc_ack = 1'b0;
    rtn_desc_valid = 1'b0;
    rtn_desc_data = '0;
    rtn_desc_resp = 2'b00;
    rtn_desc_last = 1'b0;
    fetch_range = 1'b0;
    fetch_table_error = 1'b0;
    fetch_rows_idle = 1'b1;
    fetch_idle = 1'b1;
    rtn_row_error = 1'b0;
    out_write_error = 1'b0;
    out_record_offer = 1'b0;
    out_done = 1'b0;
    out_done_resp = 2'b00;
    out_writes_idle = 1'b1;

    case (test_name)
      "basic": begin
        start_ring(rnd(1, 3));
        add_random(150, 25);
        event_percent = 40;
        disable_per_mille = 4;
      end
      "rules": begin
        start_ring(4);
        add_rule_vectors();
        check_vectors();
      end
      "abort": begin
        start_ring(rnd(1, 3));
        add_random(120, 20);
        event_percent = 30;
        abort_percent = 45;
        stale_percent = 15;
      end
      "halt": begin
        start_ring(2);
        add_random(20, 20);
        event_percent = 20;
      end
      "abort_enable": begin
        start_ring(rnd(1, 3));
        add_random(80, 20);
        event_percent = 30;
        abort_percent = 45;
        stale_percent = 15;
        enable_in_abort_percent = 60;
      end
      "withdraw": begin
        start_ring(rnd(1, 3));
        add_random(100, 10);
        event_percent = 20;
        abort_percent = 30;
        stale_percent = 10;
        disable_per_mille = 30;
        stall_percent = 40;
      end
      "tail_back": begin
        start_ring(rnd(1, 3));
        add_random(120, 10);
        event_percent = 20;
        disable_per_mille = 10;
        stall_percent = 30;
        pull_per_mille = 40;
      end
      "withdraw_halt": begin
        start_ring(2);
        add_random(40, 10);
        event_percent = 10;
        stall_percent = 70;
      end
      "abort_halt": begin
        start_ring(2);
        add_random(20, 20);
        event_percent = 20;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    regs_desc_base = AW'(ring_base);
    regs_desc_size = 4'(ring_size);

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (job_busy || job_active || job_abort_done || job_head != 0 || job_desc_req)
      fail("unit not idle after reset");
    sw_enable = 1'b1;

    if (test_name == "halt" || test_name == "abort_halt" || test_name == "withdraw_halt") begin
      for (int episode = 0; episode < 8; episode++) begin
        if (test_name == "abort_halt") cut_error_next = 1'b1;
        else if (test_name == "withdraw_halt") done_error_percent = 100;
        else if (episode % 2 == 0) read_error_next = 1'b1;
        else done_error_percent = 100;
        run_until_finished(20000, 1'b1);
        done_error_percent = 0;
        if (!(job_halt_desc || job_halt_completion)) fail($sformatf("episode %0d did not halt", episode));
        repeat (rnd(5, 30)) @(posedge clk);
        if (started != finished) fail("job started after the halt");
        rewrite_ring(rnd(1, 3), 12, 20);
      end
    end
    run_until_finished(200000, 1'b0);
    repeat (40) @(posedge clk);

    foreach (desc_ran[n]) if (!desc_ran[n]) fail($sformatf("descriptor %0d never ran", n));
    if (test_name == "basic" && (seen_status[ST_OK] == 0 || seen_status[ST_INVALID] == 0
        || seen_status[ST_READ_ERROR] == 0 || seen_status[ST_RANGE] == 0
        || seen_status[ST_WRITE_ERROR] == 0 || seen_gap_checks == 0 || seen_preview == 0
        || seen_clear_race == 0))
      fail("basic test missed a status, the start gap, a preview or a start blocked by a disabling write");
    if (test_name == "rules" && (seen_status[ST_INVALID] < 36 || seen_status[ST_OK] < 56))
      fail("rule vectors did not all run");
    if (test_name == "abort" && (seen_abort_kept == 0 || seen_abort_taken == 0 || seen_abort_late == 0
        || seen_discard == 0 || seen_stale == 0 || seen_stale_error == 0))
      fail("abort test missed a case");
    if (test_name == "halt" && (seen_halt_desc == 0 || seen_halt_completion == 0 || seen_ring_write == 0))
      fail("halt test missed a case");
    if (test_name == "abort_enable" && (seen_abort_enabled < 5 || seen_rewrite_clear < 5
        || seen_abort_taken == 0))
      fail("abort_enable test missed a case");
    if (test_name == "withdraw" && (seen_withdraw < 5 || seen_taken_withdrawn == 0))
      fail("withdraw test missed a case");
    if (test_name == "tail_back" && (seen_pull_request < 3 || seen_pull_read < 3 || seen_pull_discard < 3
        || seen_pull_rewritten < 10))
      fail("tail_back test missed a case");
    if (test_name == "withdraw_halt" && (seen_withdraw == 0 || seen_halt_completion < 8))
      fail("withdraw_halt test missed a case");
    if (test_name == "abort_halt" && (seen_cut_error < 8 || seen_halt_desc < 8))
      fail("abort_halt test missed a case");
    $display("jobs %0d, status OK %0d INVALID %0d RANGE %0d READ_ERROR %0d WRITE_ERROR %0d ABORTED %0d",
             finished, seen_status[0], seen_status[1], seen_status[2], seen_status[3], seen_status[4],
             seen_status[5]);
    $display("aborts kept %0d taken %0d late %0d, discards %0d, stale reads %0d (%0d with errors)",
             seen_abort_kept, seen_abort_taken, seen_abort_late, seen_discard, seen_stale, seen_stale_error);
    $display("aborts ending with ENABLE set %0d, ABORT_DONE cleared by ENABLE written again %0d",
             seen_abort_enabled, seen_rewrite_clear);
    $display("descriptor errors in the abort's cycle %0d", seen_cut_error);
    $display("descriptor requests withdrawn %0d, and after their AR was offered %0d",
             seen_withdraw, seen_taken_withdrawn);
    $display("tail moved back %0d: requests withdrawn %0d, reads dropped %0d, held discarded %0d, slots rewritten %0d",
             seen_pull, seen_pull_request, seen_pull_read, seen_pull_discard, seen_pull_rewritten);
    $display("writes clearing ENABLE onto a start %0d", seen_clear_race);
    $display("previews %0d, halts desc %0d completion %0d, ring writes %0d, start gaps %0d (longest %0d)",
             seen_preview, seen_halt_desc, seen_halt_completion, seen_ring_write, seen_gap_checks, max_gap);
    if (errors == 0) $display("TEST %s PASS", test_name);
    else $error("TEST %s FAIL: %0d errors", test_name, errors);
    $finish;
  end
endmodule

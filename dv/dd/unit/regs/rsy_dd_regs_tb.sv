module rsy_dd_regs_tb;
  `include "rsy_dd_params.vh"

  // register map and build values as the specification gives them
  localparam logic [15:0] ID = 16'h000;
  localparam logic [15:0] CONFIG = 16'h004;
  localparam logic [15:0] CTRL = 16'h008;
  localparam logic [15:0] STATUS = 16'h00c;
  localparam logic [15:0] IRQ_STATUS = 16'h010;
  localparam logic [15:0] IRQ_ENABLE = 16'h014;
  localparam logic [15:0] DESC_BASE_LO = 16'h018;
  localparam logic [15:0] DESC_BASE_HI = 16'h01c;
  localparam logic [15:0] DESC_SIZE = 16'h020;
  localparam logic [15:0] DESC_TAIL = 16'h024;
  localparam logic [15:0] DESC_HEAD = 16'h028;
  localparam logic [15:0] JOBS = 16'h040;
  localparam logic [15:0] READ_ERRORS = 16'h044;
  localparam logic [15:0] WRITE_ERRORS = 16'h048;
  localparam logic [15:0] OUT_SAMPLES = 16'h050;
  localparam logic [15:0] SAT_SAMPLES = 16'h058;
  localparam logic [15:0] BUSY = 16'h060;
  localparam logic [15:0] WAIT_RING = 16'h068;
  localparam logic [15:0] WAIT_OUT = 16'h070;
`ifdef RSY_SMALL
  localparam logic [31:0] ID_VALUE = 32'h52534453;
  localparam logic [31:0] CONFIG_VALUE = {8'd32, 8'd22, 8'd10, 8'd8};
  localparam int SAMPLES_PER_BEAT = 16;
  localparam int SAT_MAX = 31;
`else
  localparam logic [31:0] ID_VALUE = 32'h5253444c;
  localparam logic [31:0] CONFIG_VALUE = {8'd64, 8'd24, 8'd12, 8'd16};
  localparam int SAMPLES_PER_BEAT = 32;
  localparam int SAT_MAX = 63;
`endif
  localparam int WATCHDOG = 200000;

  // the 64-bit counters, in address order
  localparam int COUNTERS = 5;
  localparam int C_OUT = 0;
  localparam int C_SAT = 1;
  localparam int C_BUSY = 2;
  localparam int C_RING = 3;
  localparam int C_OUT_WAIT = 4;

  logic clk = 1'b0;
  logic rst_n;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [15:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;
  logic [15:0] job_head;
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
  logic job_active;
  logic out_done;
  logic [RSY_DD_SAT_INC_W-1:0] out_sat_inc;
  logic tree_wait_ring;
  logic tree_wait_out;
  logic out_wbeat;
  logic regs_enable;
  logic regs_abort;
  logic regs_enable_set;
  logic regs_enable_clear;
  logic regs_ring_write;
  logic regs_tail_write;
  logic [39:0] regs_desc_base;
  logic [3:0] regs_desc_size;
  logic [15:0] regs_desc_tail;

  always #1 clk = !clk;

  rsy_dd_regs u_dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .apb_pwrite         (apb_pwrite),
    .apb_paddr          (apb_paddr),
    .apb_pwdata         (apb_pwdata),
    .apb_pstrb          (apb_pstrb),
    .apb_pprot          (apb_pprot),
    .apb_prdata         (apb_prdata),
    .apb_pready         (apb_pready),
    .apb_pslverr        (apb_pslverr),
    .irq                (irq),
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
    .job_active         (job_active),
    .out_done           (out_done),
    .out_sat_inc       (out_sat_inc),
    .tree_wait_ring     (tree_wait_ring),
    .tree_wait_out      (tree_wait_out),
    .out_wbeat          (out_wbeat),
    .regs_enable        (regs_enable),
    .regs_abort         (regs_abort),
    .regs_enable_set    (regs_enable_set),
    .regs_enable_clear  (regs_enable_clear),
    .regs_ring_write    (regs_ring_write),
    .regs_tail_write    (regs_tail_write),
    .regs_desc_base     (regs_desc_base),
    .regs_desc_size     (regs_desc_size),
    .regs_desc_tail     (regs_desc_tail)
  );

  string test_name;
  int errors;
  longint cycle;
  bit events_on;
  int accesses;
  int error_responses;
  int counter_reads;

  // model of the register state
  bit m_enable;
  logic [3:0] m_irq_status;
  logic [3:0] m_irq_enable;
  logic [31:0] m_base_lo;
  logic [7:0] m_base_hi;
  logic [3:0] m_size;
  logic [15:0] m_tail;
  bit m_abort_pulse;
  bit m_enable_set_pulse;
  bit m_ring_pulse;
  bit m_tail_pulse;
  logic [31:0] m_jobs;
  logic [31:0] m_read_errors;
  logic [31:0] m_write_errors;
  logic [63:0] m_count[COUNTERS];

  logic [15:0] all_offsets[] = '{
    ID, CONFIG, CTRL, STATUS, IRQ_STATUS, IRQ_ENABLE, DESC_BASE_LO, DESC_BASE_HI, DESC_SIZE,
    DESC_TAIL, DESC_HEAD, JOBS, READ_ERRORS, WRITE_ERRORS
  };

  task automatic fail(string text);
    errors++;
    $error("%0t cycle %0d: %s", $time, cycle, text);
  endtask

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic bit is_counter(logic [15:0] addr);
    return addr >= OUT_SAMPLES && addr <= WAIT_OUT + 4;
  endfunction

  task automatic model_reset();
    m_enable = 0;
    m_irq_status = '0;
    m_irq_enable = '0;
    m_base_lo = '0;
    m_base_hi = '0;
    m_size = 4'd1;
    m_tail = '0;
    m_abort_pulse = 0;
    m_enable_set_pulse = 0;
    m_ring_pulse = 0;
    m_tail_pulse = 0;
    m_jobs = '0;
    m_read_errors = '0;
    m_write_errors = '0;
    for (int index = 0; index < COUNTERS; index++) m_count[index] = '0;
  endtask

  // the model follows every accepted write and every event at the clock edge
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      model_reset();
    end else begin
      logic [3:0] clear;
      clear = '0;
      m_abort_pulse = 0;
      m_enable_set_pulse = 0;
      m_ring_pulse = 0;
      m_tail_pulse = 0;
      cycle++;
      if (apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr) begin
        case ({apb_paddr[15:2], 2'b00})
          CTRL: begin
            m_abort_pulse = apb_pwdata[1];
            m_enable = apb_pwdata[0] && !apb_pwdata[1];
            m_enable_set_pulse = m_enable;
          end
          IRQ_STATUS: clear = apb_pwdata[3:0];
          IRQ_ENABLE: m_irq_enable = apb_pwdata[3:0];
          DESC_BASE_LO: begin
            m_base_lo = apb_pwdata & 32'hffffffc0;
            m_tail = '0;
            m_ring_pulse = 1;
          end
          DESC_BASE_HI: begin
            m_base_hi = apb_pwdata[7:0];
            m_tail = '0;
            m_ring_pulse = 1;
          end
          DESC_SIZE: begin
            m_size = apb_pwdata[3:0];
            m_tail = '0;
            m_ring_pulse = 1;
          end
          DESC_TAIL: begin
            m_tail = apb_pwdata[15:0];
            m_tail_pulse = 1;
          end
          default: ;
        endcase
      end
      m_irq_status = (m_irq_status & ~clear)
          | {job_ev_abort_done, job_ev_halt, job_ev_error, job_ev_done};
      m_jobs += job_ev_done;
      m_read_errors += job_ev_read_error;
      m_write_errors += job_ev_write_error;
      m_count[C_OUT] += out_wbeat ? SAMPLES_PER_BEAT : 0;
      m_count[C_SAT] += out_sat_inc;
      // job_active runs through out_done, a cycle past the record's B, which BUSY leaves out
      m_count[C_BUSY] += job_active && !out_done;
      m_count[C_RING] += tree_wait_ring;
      m_count[C_OUT_WAIT] += tree_wait_out;
    end
  end

  // outputs against the model, every cycle
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (regs_enable !== m_enable) fail("regs_enable differs from CTRL.ENABLE");
      if (regs_abort !== m_abort_pulse) fail("regs_abort differs from the abort write");
      if (regs_enable_set !== m_enable_set_pulse) fail("regs_enable_set differs from the ENABLE write");
      if (regs_ring_write !== m_ring_pulse) fail("regs_ring_write differs from the ring write");
      if (regs_tail_write !== m_tail_pulse) fail("regs_tail_write differs from the DESC_TAIL write");
      // a CTRL write that clears ENABLE is flagged in its own PREADY cycle
      if (regs_enable_clear !== (apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr
          && {apb_paddr[15:2], 2'b00} == CTRL && (!apb_pwdata[0] || apb_pwdata[1])))
        fail("regs_enable_clear differs from the CTRL write clearing ENABLE");
      if (regs_desc_base !== {m_base_hi, m_base_lo}) fail("regs_desc_base differs");
      if (regs_desc_size !== m_size) fail("regs_desc_size differs");
      if (regs_desc_tail !== m_tail) fail("regs_desc_tail differs");
      if (irq !== |(m_irq_status & m_irq_enable)) fail("irq differs from IRQ_STATUS & IRQ_ENABLE");
    end else begin
      if (apb_pready !== 1'b0) fail("apb_pready high in reset");
      if (irq !== 1'b0) fail("irq high in reset");
    end
    if (cycle > WATCHDOG) begin
      fail("cycle watchdog expired");
      finish_test();
    end
  end

  // random counter and interrupt events
  always @(negedge clk) begin
    if (events_on && rst_n === 1'b1) begin
      job_ev_done = chance(10);
      job_ev_error = chance(5);
      job_ev_halt = chance(5);
      job_ev_abort_done = chance(5);
      job_ev_read_error = chance(5);
      job_ev_write_error = chance(5);
      job_active = chance(70);
      out_done = job_active && chance(10);
      out_sat_inc = chance(30) ? $urandom_range(SAT_MAX) : 0;
      tree_wait_ring = chance(20);
      tree_wait_out = chance(20);
      out_wbeat = chance(50);
    end
  end

  // called at a falling edge, where the random process leaves the events alone once off
  task automatic events_off();
    events_on = 0;
    job_ev_done = 0;
    job_ev_error = 0;
    job_ev_halt = 0;
    job_ev_abort_done = 0;
    job_ev_read_error = 0;
    job_ev_write_error = 0;
    job_active = 0;
    out_done = 0;
    out_sat_inc = 0;
    tree_wait_ring = 0;
    tree_wait_out = 0;
    out_wbeat = 0;
  endtask

  function automatic bit expect_error(bit write, logic [15:0] addr, logic [31:0] data);
    logic [15:0] offset = {addr[15:2], 2'b00};
    bit idle = !m_enable && !job_busy;
    bit mapped = offset <= DESC_HEAD || offset == JOBS || offset == READ_ERRORS
        || offset == WRITE_ERRORS || is_counter(offset);
    bit writable = offset inside {CTRL, IRQ_STATUS, IRQ_ENABLE, DESC_BASE_LO, DESC_BASE_HI,
                                  DESC_SIZE, DESC_TAIL};
    bit ring = offset inside {DESC_BASE_LO, DESC_BASE_HI, DESC_SIZE};
    if (!mapped) return 1;
    if (!write) return 0;
    if (!writable) return 1;
    if (ring && !idle) return 1;
    if (offset == DESC_SIZE && (data < 1 || data > 15)) return 1;
    return 0;
  endfunction

  function automatic logic [31:0] expect_value(logic [15:0] addr);
    logic [15:0] offset = {addr[15:2], 2'b00};
    case (offset)
      ID: return ID_VALUE;
      CONFIG: return CONFIG_VALUE;
      CTRL: return {31'd0, m_enable};
      STATUS:
      return {27'd0, job_halt_completion, job_halt_desc, job_abort_done,
              !m_enable && !job_busy, job_busy};
      IRQ_STATUS: return {28'd0, m_irq_status};
      IRQ_ENABLE: return {28'd0, m_irq_enable};
      DESC_BASE_LO: return m_base_lo;
      DESC_BASE_HI: return {24'd0, m_base_hi};
      DESC_SIZE: return {28'd0, m_size};
      DESC_TAIL: return {16'd0, m_tail};
      DESC_HEAD: return {16'd0, job_head};
      JOBS: return m_jobs;
      READ_ERRORS: return m_read_errors;
      WRITE_ERRORS: return m_write_errors;
      default: return 32'd0;
    endcase
  endfunction

  // one APB access: setup, then exactly one wait state before PREADY
  // ready_events are raised in the PREADY cycle; the caller ends with idle() or another access
  task automatic apb(bit write, logic [15:0] addr, logic [31:0] data, output logic [31:0] rdata,
                     output bit err, input logic [3:0] ready_events = 4'b0);
    bit expected_error;
    logic [31:0] expected;
    @(negedge clk);
    apb_psel = 1;
    apb_penable = 0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = data;
    apb_pstrb = $urandom;
    apb_pprot = $urandom;
    @(negedge clk);
    apb_penable = 1;
    if (apb_pready !== 1'b0) fail($sformatf("pready in the first access cycle at 0x%03h", addr));
    expected_error = expect_error(write, addr, data);
    expected = (write || expected_error) ? 32'd0 : expect_value(addr);
    @(negedge clk);
    if (ready_events != 0)
      {job_ev_abort_done, job_ev_halt, job_ev_error, job_ev_done} = ready_events;
    if (apb_pready !== 1'b1) fail($sformatf("no pready in the second access cycle at 0x%03h", addr));
    rdata = apb_prdata;
    err = apb_pslverr;
    accesses++;
    if (err) error_responses++;
    if (err !== expected_error)
      fail($sformatf("%s 0x%03h data 0x%08h: pslverr %0d, expected %0d", write ? "write" : "read",
                     addr, data, err, expected_error));
    if (write && rdata !== 32'd0) fail($sformatf("write 0x%03h: prdata not 0", addr));
    if (!write && !is_counter(addr) && rdata !== expected)
      fail($sformatf("read 0x%03h: 0x%08h, expected 0x%08h", addr, rdata, expected));
  endtask

  task automatic idle(int count);
    repeat (count) begin
      @(negedge clk);
      apb_psel = 0;
      apb_penable = 0;
    end
  endtask

  task automatic write(logic [15:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb(1, addr, data, rdata, err);
  endtask

  task automatic read(logic [15:0] addr, output logic [31:0] rdata);
    bit err;
    apb(0, addr, 32'd0, rdata, err);
  endtask

  task automatic check(logic [15:0] addr);
    logic [31:0] rdata;
    read(addr, rdata);
  endtask

  task automatic reset_dut();
    logic [31:0] rdata;
    events_on = 0;
    rst_n = 0;
    // an access held in reset must wait
    @(negedge clk);
    apb_psel = 1;
    apb_penable = 0;
    apb_paddr = ID;
    apb_pwrite = 0;
    @(negedge clk);
    apb_penable = 1;
    repeat (4) @(negedge clk);
    apb_psel = 0;
    apb_penable = 0;
    @(negedge clk);
    model_reset();

    // an access whose setup is the first cycle after release completes normally
    rst_n = 1;
    apb_psel = 1;
    apb_paddr = CONFIG;
    @(negedge clk);
    apb_penable = 1;
    if (apb_pready !== 1'b0) fail("pready in the first access cycle after reset");
    @(negedge clk);
    if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0 || apb_prdata !== CONFIG_VALUE)
      fail("the first access after reset did not complete with CONFIG");
    accesses++;
  endtask

  // a quiet counter read: LO then HI, which returns the HI half held by the LO read
  task automatic check_counter(int index);
    logic [15:0] addr = OUT_SAMPLES + 16'(8 * index);
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] expected = m_count[index];
    read(addr, low);
    read(addr + 4, high);
    counter_reads++;
    if ({high, low} !== expected)
      fail($sformatf("counter at 0x%03h: 0x%08h_%08h, expected 0x%016h", addr, high, low, expected));
  endtask

  task automatic check_counters();
    bit was_on = events_on;
    events_off();
    idle(4);
    for (int index = 0; index < COUNTERS; index++) check_counter(index);
    check(JOBS);
    check(READ_ERRORS);
    check(WRITE_ERRORS);
    events_on = was_on;
  endtask

  task automatic test_reset();
    // every register at its reset value, from the first cycle after release
    foreach (all_offsets[index]) check(all_offsets[index]);
    for (int index = 0; index < COUNTERS; index++) check_counter(index);
  endtask

  task automatic test_access();
    logic [31:0] rdata;
    bit err;
    logic [15:0] unmapped[] = '{16'h02c, 16'h030, 16'h03c, 16'h04c, 16'h078, 16'h07c, 16'h080,
                                16'h100, 16'h800, 16'hfffc};
    logic [31:0] sizes[] = '{0, 16, 17, 32'h11, 32'h100, 32'h80000001, 1, 15, 7};
    logic [15:0] read_only[] = '{ID, CONFIG, STATUS, DESC_HEAD, JOBS, READ_ERRORS, WRITE_ERRORS,
                                 OUT_SAMPLES, OUT_SAMPLES + 4, BUSY, WAIT_OUT + 4};
    job_head = 16'h1234;
    foreach (unmapped[index]) begin
      apb(0, unmapped[index], 0, rdata, err);
      apb(1, unmapped[index], $urandom, rdata, err);
    end
    foreach (read_only[index]) apb(1, read_only[index], 32'hffffffff, rdata, err);
    foreach (all_offsets[index]) check(all_offsets[index]);

    // read/write registers, with bits 1:0 of the address ignored
    write(IRQ_ENABLE, 32'hffffffff);
    check(IRQ_ENABLE);
    write(IRQ_ENABLE | 16'h3, 32'h5);
    check(IRQ_ENABLE | 16'h2);
    write(DESC_BASE_LO, 32'hffffffff);
    write(DESC_BASE_HI, 32'hffffffff);
    check(DESC_BASE_LO);
    check(DESC_BASE_HI);
    write(DESC_BASE_LO, 32'h12345678);
    write(DESC_BASE_HI, 32'h000000ab);
    check(DESC_BASE_LO);
    check(DESC_BASE_HI);
    write(DESC_TAIL, 32'hffff_abcd);
    check(DESC_TAIL);

    // ring size in range only
    foreach (sizes[index]) begin
      write(DESC_SIZE, sizes[index]);
      check(DESC_SIZE);
    end

    // random accesses against the model
    repeat (400) begin
      logic [15:0] addr = chance(70) ? all_offsets[$urandom_range(all_offsets.size() - 1)]
          : 16'($urandom_range(16'h7f)) & 16'hfffc;
      if (chance(20)) job_busy = $urandom;
      job_head = $urandom;
      {job_abort_done, job_halt_desc, job_halt_completion} = $urandom;
      if (addr == CTRL && chance(50)) apb(1, addr, $urandom_range(1), rdata, err);
      else apb(chance(50), addr, chance(50) ? $urandom : $urandom_range(16), rdata, err);
      if (chance(30)) idle($urandom_range(2));
    end
    job_busy = 0;
  endtask

  task automatic test_ctrl();
    // enable, and the ring registers refused while enabled or busy
    write(CTRL, 32'h1);
    check(CTRL);
    check(STATUS);
    write(DESC_BASE_LO, 32'h4000);
    write(DESC_SIZE, 32'h3);
    write(DESC_TAIL, 32'h5);
    check(DESC_TAIL);
    write(CTRL, 32'h0);
    job_busy = 1;
    check(STATUS);
    write(DESC_BASE_HI, 32'h12);
    write(DESC_TAIL, 32'h9);
    job_busy = 0;
    check(STATUS);

    // accepted ring writes reset the tail
    write(DESC_BASE_LO, 32'h0001_0040);
    check(DESC_TAIL);
    write(DESC_TAIL, 32'h7);
    write(DESC_BASE_HI, 32'h3);
    write(DESC_TAIL, 32'h8);
    write(DESC_SIZE, 32'h9);
    check(DESC_TAIL);
    check(DESC_SIZE);

    // abort clears ENABLE whatever bit 0 holds, and reads as 0
    write(CTRL, 32'h1);
    write(CTRL, 32'h3);
    check(CTRL);
    write(CTRL, 32'h1);
    write(CTRL, 32'h2);
    check(CTRL);
    write(CTRL, 32'h2);
    idle(3);

    // STATUS follows the job inputs
    for (int bits = 0; bits < 32; bits++) begin
      {job_halt_completion, job_halt_desc, job_abort_done, job_busy} = bits[3:0];
      if (bits[4]) write(CTRL, 32'h1);
      else write(CTRL, 32'h0);
      check(STATUS);
    end
    job_busy = 0;
    write(CTRL, 32'h0);
  endtask

  task automatic test_irq();
    events_on = 1;
    repeat (300) begin
      logic [15:0] addr = chance(50) ? IRQ_STATUS : IRQ_ENABLE;
      if (chance(60)) write(addr, $urandom);
      else check(addr);
      if (chance(30)) idle($urandom_range(3));
    end
    events_off();

    // an event in the cycle of its clearing write leaves the bit set
    write(IRQ_ENABLE, 32'hf);
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      logic [31:0] rdata;
      bit err;
      apb(1, IRQ_STATUS, 32'hf, rdata, err, 4'b1 << bit_index);
      idle(1);
      {job_ev_abort_done, job_ev_halt, job_ev_error, job_ev_done} = 4'b0;
      check(IRQ_STATUS);
      if (m_irq_status !== 4'b1 << bit_index) fail("event lost to a clearing write");
      write(IRQ_STATUS, 32'hf);
      check(IRQ_STATUS);
    end
  endtask

  task automatic preset(int index, logic [63:0] value);
    case (index)
      C_OUT: {u_dut.u_out_samples.high_q, u_dut.u_out_samples.low_q} = value;
      C_SAT: {u_dut.u_sat_samples.high_q, u_dut.u_sat_samples.low_q} = value;
      C_BUSY: {u_dut.u_busy.high_q, u_dut.u_busy.low_q} = value;
      C_RING: {u_dut.u_wait_ring.high_q, u_dut.u_wait_ring.low_q} = value;
      default: {u_dut.u_wait_out.high_q, u_dut.u_wait_out.low_q} = value;
    endcase
    m_count[index] = value;
  endtask

  task automatic test_counters();
    logic [31:0] low;
    logic [31:0] high;

    // random events
    events_on = 1;
    repeat (20) begin
      idle($urandom_range(50, 200));
      check_counters();
    end

    // carries into the high half, with the presets right before the events
    for (int index = 0; index < COUNTERS; index++) begin
      events_off();
      idle(2);
      @(negedge clk);
      preset(index, {32'h0000_1233 + 32'(index), 32'hffff_ffff - 32'($urandom_range(3))});
      events_on = 1;
      idle(40);
      check_counters();
      events_off();
      idle(3);
      preset(index, 64'hffff_ffff_ffff_fff0);
      events_on = 1;
      idle(40);
      check_counters();
    end

    // LO captures HI, so a carry between the reads does not show
    events_off();
    idle(3);
    preset(C_BUSY, 64'h0000_0005_ffff_fff0);
    read(BUSY, low);
    if (low !== 32'hffff_fff0) fail("BUSY_LO before the carry");
    job_active = 1;
    idle(40);
    job_active = 0;
    read(BUSY + 4, high);
    if (high !== 32'h5) fail($sformatf("BUSY_HI 0x%08h after a carry, expected the held 0x5", high));
    read(BUSY, low);
    read(BUSY + 4, high);
    if ({high, low} !== m_count[C_BUSY]) fail("BUSY after the carry");

    // a LO read in any cycle around the carry gives a coherent pair while BUSY counts
    for (int offset = 0; offset < 8; offset++) begin
      logic [63:0] start = {32'h77, 32'hffff_ffff - 32'(offset)};
      preset(C_BUSY, start);
      job_active = 1;
      read(BUSY, low);
      read(BUSY + 4, high);
      job_active = 0;
      if ({high, low} < start || {high, low} > start + 20)
        fail($sformatf("BUSY read as 0x%08h_%08h across a carry from 0x%016h", high, low, start));
      idle(4);
    end

    // the 32-bit counters wrap
    u_dut.jobs_q = 32'hffff_ffff;
    u_dut.read_errors_q = 32'hffff_fffe;
    u_dut.write_errors_q = 32'hffff_ffff;
    m_jobs = 32'hffff_ffff;
    m_read_errors = 32'hffff_fffe;
    m_write_errors = 32'hffff_ffff;
    events_on = 1;
    idle(60);
    check_counters();
  endtask

  // an access open across the release of reset, either set up in reset or cut by it, is
  // decoded from the port and answered in the third cycle of its access phase
  task automatic across_reset(bit write, logic [15:0] addr, logic [31:0] data, bit setup_in_reset,
                              int hold);
    bit expected_error;
    logic [31:0] expected;
    events_off();
    idle(1);
    if (setup_in_reset) rst_n = 0;
    apb_psel = 1;
    apb_penable = 0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = data;
    @(negedge clk);
    apb_penable = 1;
    rst_n = 0;
    repeat (hold) begin
      @(negedge clk);
      if (apb_pready !== 1'b0) fail("pready in reset");
    end
    model_reset();
    rst_n = 1;
    expected_error = expect_error(write, addr, data);
    expected = (write || expected_error) ? 32'd0 : expect_value(addr);
    @(negedge clk);
    if (apb_pready !== 1'b0) fail($sformatf("pready in the first cycle after release at 0x%03h", addr));
    @(negedge clk);
    if (apb_pready !== 1'b1)
      fail($sformatf("no pready in the third access cycle at 0x%03h after release", addr));
    accesses++;
    if (apb_pslverr !== expected_error)
      fail($sformatf("%s 0x%03h across reset: pslverr %0d, expected %0d", write ? "write" : "read",
                     addr, apb_pslverr, expected_error));
    if (!write && apb_prdata !== expected)
      fail($sformatf("read 0x%03h across reset: 0x%08h, expected 0x%08h", addr, apb_prdata,
                     expected));
    if (write && apb_prdata !== 32'd0) fail("write across reset: prdata not 0");
    idle(1);
  endtask

  task automatic test_reset_access();
    logic [31:0] rdata;
    for (int round = 0; round < 8; round++) begin
      bit setup_in_reset = round[0];
      int hold = $urandom_range(1, 6);
      job_busy = 0;
      {job_halt_completion, job_halt_desc, job_abort_done} = 3'(round);
      across_reset(0, STATUS, 0, setup_in_reset, hold);
      across_reset(1, CTRL, 32'h1, setup_in_reset, hold);
      if (regs_enable !== 1'b1) fail("CTRL=1 written across reset left ENABLE clear");
      check(CTRL);
      across_reset(0, CONFIG, 0, setup_in_reset, hold);
      across_reset(1, IRQ_ENABLE, 32'h5, setup_in_reset, hold);
      check(IRQ_ENABLE);
      across_reset(1, ID, 32'h1, setup_in_reset, hold);
    end
    // the next access, set up out of reset, has one wait state again
    read(STATUS, rdata);
  endtask

  // BUSY counts each job from job_start through the record's B, the cycle before out_done
  task automatic test_busy_span();
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned expected = 0;
    events_off();
    idle(2);
    repeat (40) begin
      int span = $urandom_range(1, 30);
      @(negedge clk);
      job_active = 1;
      repeat (span - 1) @(negedge clk);
      out_done = 1;
      @(negedge clk);
      out_done = 0;
      job_active = 0;
      expected += span - 1;
      repeat ($urandom_range(1, 5)) @(negedge clk);
    end
    read(BUSY, low);
    read(BUSY + 4, high);
    if ({high, low} !== expected)
      fail($sformatf("BUSY %0d after 40 jobs, expected %0d", {high, low}, expected));
    check_counters();
    foreach (all_offsets[index]) check(all_offsets[index]);
  endtask

  task automatic finish_test();
    if (accesses < 20) fail($sformatf("only %0d accesses", accesses));
    $display("accesses %0d error responses %0d counter reads %0d", accesses, error_responses,
             counter_reads);
    if (errors == 0) $display("TEST %s PASS", test_name);
    else $display("TEST %s FAIL: %0d errors", test_name, errors);
    $finish;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    accesses = 0;
    error_responses = 0;
    counter_reads = 0;
    events_off();
    apb_psel = 0;
    apb_penable = 0;
    apb_pwrite = 0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    job_head = '0;
    job_busy = 0;
    job_abort_done = 0;
    job_halt_desc = 0;
    job_halt_completion = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reset";
    reset_dut();

    case (test_name)
      "reset": test_reset();
      "access": test_access();
      "ctrl": test_ctrl();
      "irq": test_irq();
      "counters": test_counters();
      "reset_access": test_reset_access();
      "busy_span": test_busy_span();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    idle(4);
    finish_test();
  end
endmodule

module rsy_regs (
  clk,
  rst_n,
  apb_psel,
  apb_penable,
  apb_pwrite,
  apb_paddr,
  apb_pwdata,
  apb_prdata,
  apb_pready,
  apb_pslverr,
  sched_q_idle,
  sched_q_busy,
  sched_q_drained,
  sched_q_abort_done,
  sched_q_desc_error,
  pref_count_burst,
  rtn_count_beat,
  lkp_count_busy,
  lkp_count_stall_lane,
  lkp_count_stall_credit,
  filt_count_valid,
  filt_count_queue,
  filt_count_bin,
  filt_count_accept,
  filt_count_drop_spectrum,
  filt_count_drop_interval,
  wr_error_valid,
  wr_error_queue,
  cmpl_valid,
  cmpl_queue,
  cmpl_select,
  cmpl_records,
  cmpl_read_error,
  cmpl_halt,
  cand_q_enable,
  cand_q_drain,
  cand_q_abort,
  cand_q_ring_reset,
  cand_q_desc_base,
  cand_q_desc_size,
  cand_q_desc_tail,
  cand_q_quantum,
  cand_q_quota,
  cand_q_halt,
  regs_q_cand_base,
  regs_q_cand_size,
  regs_q_cand_head,
  regs_q_cand_tail,
  regs_q_cand_reset,
  regs_q_quota_interval,
  regs_interval,
  regs_interval_restart,
  irq
);
  `include "rsy_params.vh"

  localparam QN = RSY_QUEUES;
  localparam CW = 3;
  localparam [31:0] ID_VALUE = {24'h525359, RSY_BUILD_ID};
  localparam [4:0] LOG2_MAX_BINS = RSY_NBINS_W - 1;
  localparam [7:0] BEAT_BYTES = RSY_AXI_SW;
  localparam [3:0] QUEUE_FIELD = RSY_QUEUES;
  localparam [3:0] LEVEL_FIELD = RSY_LEVELS;
  localparam [7:0] HARMONIC_FIELD = RSY_H;
  localparam [31:0] CONFIG_VALUE = {
    BEAT_BYTES, 3'd0, LOG2_MAX_BINS, QUEUE_FIELD, LEVEL_FIELD, HARMONIC_FIELD
  };

  // global word addresses
  localparam [13:0] WA_ID = RSY_REG_ID[15:2];
  localparam [13:0] WA_CONFIG = RSY_REG_CONFIG[15:2];
  localparam [13:0] WA_INTERVAL = RSY_REG_INTERVAL[15:2];
  localparam [13:0] WA_IRQ_SUMMARY = RSY_REG_IRQ_SUMMARY[15:2];
  localparam [13:0] WA_BUSY_LO = RSY_REG_BUSY_LO[15:2];
  localparam [13:0] WA_BUSY_HI = RSY_REG_BUSY_HI[15:2];
  localparam [13:0] WA_STALL_LANE_LO = RSY_REG_STALL_LANE_LO[15:2];
  localparam [13:0] WA_STALL_LANE_HI = RSY_REG_STALL_LANE_HI[15:2];
  localparam [13:0] WA_STALL_CREDIT_LO = RSY_REG_STALL_CREDIT_LO[15:2];
  localparam [13:0] WA_STALL_CREDIT_HI = RSY_REG_STALL_CREDIT_HI[15:2];
  localparam [13:0] WA_READ_BURSTS_LO = RSY_REG_READ_BURSTS_LO[15:2];
  localparam [13:0] WA_READ_BURSTS_HI = RSY_REG_READ_BURSTS_HI[15:2];
  localparam [13:0] WA_READ_BEATS_LO = RSY_REG_READ_BEATS_LO[15:2];
  localparam [13:0] WA_READ_BEATS_HI = RSY_REG_READ_BEATS_HI[15:2];

  localparam [8:0] QBLOCK_FIRST = RSY_REG_QBASE[15:7];

  input wire clk;
  input wire rst_n;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  // bits 1:0 of the address are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RSY_APB_AW-1:0] apb_paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [RSY_APB_DW-1:0] apb_pwdata;
  output wire [RSY_APB_DW-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  input wire [QN-1:0] sched_q_idle;
  input wire [QN-1:0] sched_q_busy;
  input wire [QN-1:0] sched_q_drained;
  input wire [QN-1:0] sched_q_abort_done;
  input wire [QN-1:0] sched_q_desc_error;
  input wire pref_count_burst;
  input wire rtn_count_beat;
  input wire lkp_count_busy;
  input wire lkp_count_stall_lane;
  input wire lkp_count_stall_credit;
  input wire filt_count_valid;
  input wire [RSY_QW-1:0] filt_count_queue;
  input wire filt_count_bin;
  input wire [CW-1:0] filt_count_accept;
  input wire [CW-1:0] filt_count_drop_spectrum;
  input wire [CW-1:0] filt_count_drop_interval;
  input wire wr_error_valid;
  input wire [RSY_QW-1:0] wr_error_queue;
  input wire cmpl_valid;
  input wire [RSY_QW-1:0] cmpl_queue;
  input wire [QN-1:0] cmpl_select;
  input wire [31:0] cmpl_records;
  input wire cmpl_read_error;
  input wire cmpl_halt;
  output wire [QN-1:0] cand_q_enable;
  output wire [QN-1:0] cand_q_drain;
  output wire [QN-1:0] cand_q_abort;
  output wire [QN-1:0] cand_q_ring_reset;
  output wire [QN*RSY_AXI_AW-1:0] cand_q_desc_base;
  output wire [QN*RSY_DSIZE_W-1:0] cand_q_desc_size;
  output wire [QN*RSY_DPTR_W-1:0] cand_q_desc_tail;
  output wire [QN*RSY_QUANTUM_W-1:0] cand_q_quantum;
  output wire [QN*RSY_QUOTA_W-1:0] cand_q_quota;
  output wire [QN-1:0] cand_q_halt;
  output wire [QN*RSY_AXI_AW-1:0] regs_q_cand_base;
  output wire [QN*RSY_CSIZE_W-1:0] regs_q_cand_size;
  output wire [QN*RSY_CPTR_W-1:0] regs_q_cand_head;
  output wire [QN*RSY_CPTR_W-1:0] regs_q_cand_tail;
  output wire [QN-1:0] regs_q_cand_reset;
  output wire [QN*RSY_QUOTA_W-1:0] regs_q_quota_interval;
  output wire [31:0] regs_interval;
  output wire regs_interval_restart;
  output wire [QN-1:0] irq;


  // apb access phases
  reg pready_q;
  reg pslverr_q;
  reg [31:0] prdata_q;
  reg [RSY_APB_AW-1:2] paddr_q;
  reg addr_held_q;
  wire addr_take;
  wire access_first;
  wire read_first;
  wire write_fire;
  wire [13:0] word_addr;
  wire global_hit;
  wire [8:0] block_index;
  wire queue_hit;
  wire [8:0] queue_offset_wide;
  wire [RSY_QW-1:0] queue_index;
  wire [4:0] queue_word;

  assign addr_take = apb_psel && (!apb_penable || !addr_held_q);
  assign access_first = apb_psel && apb_penable && !pready_q && addr_held_q;
  assign read_first = access_first && !apb_pwrite;
  assign write_fire = pready_q && apb_psel && apb_penable && apb_pwrite && !pslverr_q;
  assign word_addr = paddr_q[15:2];
  assign global_hit = (paddr_q[15:8] == 8'd0);
  assign block_index = paddr_q[15:7];
  assign queue_offset_wide = block_index - QBLOCK_FIRST;
  assign queue_hit = (block_index >= QBLOCK_FIRST) && (queue_offset_wide < QN);
  assign queue_index = queue_offset_wide[RSY_QW-1:0];
  assign queue_word = paddr_q[6:2];

  // The address is taken in the setup phase, which APB holds for one cycle before
  // every access phase, so the input delay of PADDR stays off the read mux.
  // An access still open when reset is released takes it in its first cycle out
  // of reset instead, from the held port, and completes one cycle later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      paddr_q <= {(RSY_APB_AW - 2) {1'b0}};
      addr_held_q <= 1'b0;
    end else begin
      if (addr_take) begin
        paddr_q <= apb_paddr[RSY_APB_AW-1:2];
        addr_held_q <= 1'b1;
      end else if (pready_q) begin
        addr_held_q <= 1'b0;
      end
    end
  end

  // global registers
  reg [31:0] interval_q;
  reg interval_restart_q;
  // Counter events are registered once, so the increments start from a flop.
  reg [4:0] count_events_q;
  wire [31:0] busy_low;
  wire [31:0] busy_held;
  wire [31:0] stall_lane_low;
  wire [31:0] stall_lane_held;
  wire [31:0] stall_credit_low;
  wire [31:0] stall_credit_held;
  wire [31:0] read_burst_low;
  wire [31:0] read_burst_held;
  wire [31:0] read_beat_low;
  wire [31:0] read_beat_held;

  // queue registers
  wire queue_mapped;
  wire queue_read_only;
  wire queue_ring_register;
  wire queue_range_error;
  wire [31:0] queue_rdata;
  wire [QN-1:0] queue_idle;

  // access decode
  reg global_mapped;
  reg global_writable;
  reg [31:0] global_rdata;
  wire access_error;
  wire read_error;

  always @(*) begin
    global_mapped = 1'b1;
    global_writable = 1'b0;
    global_rdata = 32'd0;
    case (word_addr)
      WA_ID: global_rdata = ID_VALUE;
      WA_CONFIG: global_rdata = CONFIG_VALUE;
      WA_INTERVAL: begin
        global_rdata = interval_q;
        global_writable = 1'b1;
      end
      WA_IRQ_SUMMARY: global_rdata = {{(32 - QN) {1'b0}}, irq};
      WA_BUSY_LO: global_rdata = busy_low;
      WA_BUSY_HI: global_rdata = busy_held;
      WA_STALL_LANE_LO: global_rdata = stall_lane_low;
      WA_STALL_LANE_HI: global_rdata = stall_lane_held;
      WA_STALL_CREDIT_LO: global_rdata = stall_credit_low;
      WA_STALL_CREDIT_HI: global_rdata = stall_credit_held;
      WA_READ_BURSTS_LO: global_rdata = read_burst_low;
      WA_READ_BURSTS_HI: global_rdata = read_burst_held;
      WA_READ_BEATS_LO: global_rdata = read_beat_low;
      WA_READ_BEATS_HI: global_rdata = read_beat_held;
      default: global_mapped = 1'b0;
    endcase
  end

  assign access_error =
      global_hit ? (!global_mapped || (apb_pwrite && !global_writable))
    : queue_hit ? (!queue_mapped
                   || (apb_pwrite && queue_read_only)
                   || (apb_pwrite && queue_ring_register && !queue_idle[queue_index])
                   || (apb_pwrite && queue_range_error))
    : 1'b1;

  // The write checks do not reach PRDATA, which a write clears anyway, so the
  // input delay of PWDATA stays off the read mux.
  assign read_error = global_hit ? !global_mapped : queue_hit ? !queue_mapped : 1'b1;

  // response, one wait state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= 32'd0;
    end else begin
      pready_q <= access_first;
      if (access_first) begin
        pslverr_q <= access_error;
        if (read_error || apb_pwrite) begin
          prdata_q <= 32'd0;
        end else if (global_hit) begin
          prdata_q <= global_rdata;
        end else begin
          prdata_q <= queue_rdata;
        end
      end
    end
  end

  assign apb_pready  = pready_q;
  assign apb_pslverr = pready_q && pslverr_q;
  assign apb_prdata  = prdata_q;

  // global registers and counters
  wire global_write;
  wire global_read_lo;

  assign global_write   = write_fire && global_hit;
  assign global_read_lo = read_first && global_hit && global_mapped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_q <= 32'd0;
      interval_restart_q <= 1'b0;
      count_events_q <= 5'd0;
    end else begin
      interval_restart_q <= global_write && (word_addr == WA_INTERVAL);
      if (global_write && (word_addr == WA_INTERVAL)) begin
        interval_q <= apb_pwdata;
      end

      count_events_q <= {
        lkp_count_busy,
        lkp_count_stall_lane,
        lkp_count_stall_credit,
        pref_count_burst,
        rtn_count_beat
      };
    end
  end

  rsy_regs_counter u_busy (
    .clk    (clk),
    .rst_n  (rst_n),
    .step   (count_events_q[4]),
    .capture(global_read_lo && (word_addr == WA_BUSY_LO)),
    .low    (busy_low),
    .held   (busy_held)
  );

  rsy_regs_counter u_stall_lane (
    .clk    (clk),
    .rst_n  (rst_n),
    .step   (count_events_q[3]),
    .capture(global_read_lo && (word_addr == WA_STALL_LANE_LO)),
    .low    (stall_lane_low),
    .held   (stall_lane_held)
  );

  rsy_regs_counter u_stall_credit (
    .clk    (clk),
    .rst_n  (rst_n),
    .step   (count_events_q[2]),
    .capture(global_read_lo && (word_addr == WA_STALL_CREDIT_LO)),
    .low    (stall_credit_low),
    .held   (stall_credit_held)
  );

  rsy_regs_counter u_read_bursts (
    .clk    (clk),
    .rst_n  (rst_n),
    .step   (count_events_q[1]),
    .capture(global_read_lo && (word_addr == WA_READ_BURSTS_LO)),
    .low    (read_burst_low),
    .held   (read_burst_held)
  );

  rsy_regs_counter u_read_beats (
    .clk    (clk),
    .rst_n  (rst_n),
    .step   (count_events_q[0]),
    .capture(global_read_lo && (word_addr == WA_READ_BEATS_LO)),
    .low    (read_beat_low),
    .held   (read_beat_held)
  );

  rsy_regs_queue u_queue (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .write_fire              (write_fire),
    .read_first              (read_first),
    .queue_hit               (queue_hit),
    .queue_index             (queue_index),
    .queue_word              (queue_word),
    .apb_pwdata              (apb_pwdata),
    .sched_q_idle            (sched_q_idle),
    .sched_q_busy            (sched_q_busy),
    .sched_q_drained         (sched_q_drained),
    .sched_q_abort_done      (sched_q_abort_done),
    .sched_q_desc_error      (sched_q_desc_error),
    .filt_count_valid        (filt_count_valid),
    .filt_count_queue        (filt_count_queue),
    .filt_count_bin          (filt_count_bin),
    .filt_count_accept       (filt_count_accept),
    .filt_count_drop_spectrum(filt_count_drop_spectrum),
    .filt_count_drop_interval(filt_count_drop_interval),
    .wr_error_valid          (wr_error_valid),
    .wr_error_queue          (wr_error_queue),
    .cmpl_valid              (cmpl_valid),
    .cmpl_queue              (cmpl_queue),
    .cmpl_select             (cmpl_select),
    .cmpl_records            (cmpl_records),
    .cmpl_read_error         (cmpl_read_error),
    .cmpl_halt               (cmpl_halt),
    .queue_mapped            (queue_mapped),
    .queue_read_only         (queue_read_only),
    .queue_ring_register     (queue_ring_register),
    .queue_range_error       (queue_range_error),
    .queue_rdata             (queue_rdata),
    .queue_idle              (queue_idle),
    .cand_q_enable           (cand_q_enable),
    .cand_q_drain            (cand_q_drain),
    .cand_q_abort            (cand_q_abort),
    .cand_q_ring_reset       (cand_q_ring_reset),
    .cand_q_desc_base        (cand_q_desc_base),
    .cand_q_desc_size        (cand_q_desc_size),
    .cand_q_desc_tail        (cand_q_desc_tail),
    .cand_q_quantum          (cand_q_quantum),
    .cand_q_quota            (cand_q_quota),
    .cand_q_halt             (cand_q_halt),
    .regs_q_cand_base        (regs_q_cand_base),
    .regs_q_cand_size        (regs_q_cand_size),
    .regs_q_cand_head        (regs_q_cand_head),
    .regs_q_cand_tail        (regs_q_cand_tail),
    .regs_q_cand_reset       (regs_q_cand_reset),
    .regs_q_quota_interval   (regs_q_quota_interval),
    .irq                     (irq)
  );

  assign regs_interval = interval_q;
  assign regs_interval_restart = interval_restart_q;

endmodule

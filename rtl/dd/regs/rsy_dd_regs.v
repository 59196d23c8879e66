module rsy_dd_regs (
  clk,
  rst_n,
  apb_psel,
  apb_penable,
  apb_pwrite,
  apb_paddr,
  apb_pwdata,
  apb_pstrb,
  apb_pprot,
  apb_prdata,
  apb_pready,
  apb_pslverr,
  irq,
  job_head,
  job_busy,
  job_abort_done,
  job_halt_desc,
  job_halt_completion,
  job_ev_done,
  job_ev_error,
  job_ev_halt,
  job_ev_abort_done,
  job_ev_read_error,
  job_ev_write_error,
  job_active,
  out_done,
  out_sat_inc,
  tree_wait_ring,
  tree_wait_out,
  out_wbeat,
  regs_enable,
  regs_abort,
  regs_enable_set,
  regs_enable_clear,
  regs_ring_write,
  regs_tail_write,
  regs_desc_base,
  regs_desc_size,
  regs_desc_tail
);
  `include "rsy_dd_params.vh"

  localparam [31:0] ID_VALUE = {RSY_DD_ID_BASE[31:8], RSY_DD_BUILD_ID};
  localparam [7:0] ROWS_FIELD = RSY_DD_R;
  localparam [3:0] C_FIELD = RSY_DD_C_LOG2_MAX;
  localparam [4:0] LEN_FIELD = RSY_DD_LEN_LOG2_MAX;
  localparam [7:0] BEAT_FIELD = RSY_DD_BEAT_BYTES;
  localparam [31:0] CONFIG_VALUE = {BEAT_FIELD, 3'd0, LEN_FIELD, 4'd0, C_FIELD, ROWS_FIELD};
  localparam OUT_INC_W = RSY_DD_LOG2_BEAT_S16 + 1;
  localparam [OUT_INC_W-1:0] OUT_STEP = RSY_DD_BEAT_S16;
  localparam IRQ_W = RSY_DD_IRQ_W;
  localparam BASE_LO_W = 32 - RSY_DD_ALIGN_SHIFT;
  localparam BASE_HI_W = RSY_DD_AXI_AW - 32;

  // word addresses
  localparam [13:0] WA_ID = RSY_DD_REG_ID[15:2];
  localparam [13:0] WA_CONFIG = RSY_DD_REG_CONFIG[15:2];
  localparam [13:0] WA_CTRL = RSY_DD_REG_CTRL[15:2];
  localparam [13:0] WA_STATUS = RSY_DD_REG_STATUS[15:2];
  localparam [13:0] WA_IRQ_STATUS = RSY_DD_REG_IRQ_STATUS[15:2];
  localparam [13:0] WA_IRQ_ENABLE = RSY_DD_REG_IRQ_ENABLE[15:2];
  localparam [13:0] WA_DESC_BASE_LO = RSY_DD_REG_DESC_BASE_LO[15:2];
  localparam [13:0] WA_DESC_BASE_HI = RSY_DD_REG_DESC_BASE_HI[15:2];
  localparam [13:0] WA_DESC_SIZE = RSY_DD_REG_DESC_SIZE[15:2];
  localparam [13:0] WA_DESC_TAIL = RSY_DD_REG_DESC_TAIL[15:2];
  localparam [13:0] WA_DESC_HEAD = RSY_DD_REG_DESC_HEAD[15:2];
  localparam [13:0] WA_JOBS = RSY_DD_REG_JOBS[15:2];
  localparam [13:0] WA_READ_ERRORS = RSY_DD_REG_READ_ERRORS[15:2];
  localparam [13:0] WA_WRITE_ERRORS = RSY_DD_REG_WRITE_ERRORS[15:2];
  localparam [13:0] WA_OUT_SAMPLES_LO = RSY_DD_REG_OUT_SAMPLES_LO[15:2];
  localparam [13:0] WA_OUT_SAMPLES_HI = RSY_DD_REG_OUT_SAMPLES_HI[15:2];
  localparam [13:0] WA_SAT_SAMPLES_LO = RSY_DD_REG_SAT_SAMPLES_LO[15:2];
  localparam [13:0] WA_SAT_SAMPLES_HI = RSY_DD_REG_SAT_SAMPLES_HI[15:2];
  localparam [13:0] WA_BUSY_LO = RSY_DD_REG_BUSY_LO[15:2];
  localparam [13:0] WA_BUSY_HI = RSY_DD_REG_BUSY_HI[15:2];
  localparam [13:0] WA_WAIT_RING_LO = RSY_DD_REG_WAIT_RING_LO[15:2];
  localparam [13:0] WA_WAIT_RING_HI = RSY_DD_REG_WAIT_RING_HI[15:2];
  localparam [13:0] WA_WAIT_OUT_LO = RSY_DD_REG_WAIT_OUT_LO[15:2];
  localparam [13:0] WA_WAIT_OUT_HI = RSY_DD_REG_WAIT_OUT_HI[15:2];

  input wire clk;
  input wire rst_n;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [RSY_DD_APB_AW-1:0] apb_paddr;
  input wire [RSY_DD_APB_DW-1:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  output wire [RSY_DD_APB_DW-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq;
  input wire [RSY_DD_DPTR_W-1:0] job_head;
  input wire job_busy;
  input wire job_abort_done;
  input wire job_halt_desc;
  input wire job_halt_completion;
  input wire job_ev_done;
  input wire job_ev_error;
  input wire job_ev_halt;
  input wire job_ev_abort_done;
  input wire job_ev_read_error;
  input wire job_ev_write_error;
  input wire job_active;
  input wire out_done;
  input wire [RSY_DD_SAT_INC_W-1:0] out_sat_inc;
  input wire tree_wait_ring;
  input wire tree_wait_out;
  input wire out_wbeat;
  output wire regs_enable;
  output wire regs_abort;
  output wire regs_enable_set;
  output wire regs_enable_clear;
  output wire regs_ring_write;
  output wire regs_tail_write;
  output wire [RSY_DD_AXI_AW-1:0] regs_desc_base;
  output wire [RSY_DD_DSIZE_W-1:0] regs_desc_size;
  output wire [RSY_DD_DPTR_W-1:0] regs_desc_tail;

  // apb access phases
  reg pready_q;
  reg pslverr_q;
  reg [31:0] prdata_q;
  reg [RSY_DD_APB_AW-1:2] paddr_q;
  reg addr_held_q;
  wire addr_take;
  wire access_first;
  wire read_first;
  wire write_fire;
  wire [13:0] word_addr;

  // control and ring registers
  reg enable_q;
  reg abort_q;
  reg enable_set_q;
  reg enable_clear_q;
  reg ring_write_q;
  reg tail_write_q;
  reg [IRQ_W-1:0] irq_status_q;
  reg [IRQ_W-1:0] irq_enable_q;
  reg [BASE_LO_W-1:0] base_lo_q;
  reg [BASE_HI_W-1:0] base_hi_q;
  reg [RSY_DD_DSIZE_W-1:0] size_q;
  reg [RSY_DD_DPTR_W-1:0] tail_q;
  wire idle;
  wire [4:0] status;
  wire [IRQ_W-1:0] irq_events;
  wire [IRQ_W-1:0] irq_clear;

  // counters
  reg [31:0] jobs_q;
  reg [31:0] read_errors_q;
  reg [31:0] write_errors_q;
  wire [31:0] out_samples_low;
  wire [31:0] out_samples_held;
  wire [31:0] sat_samples_low;
  wire [31:0] sat_samples_held;
  wire [31:0] busy_low;
  wire [31:0] busy_held;
  wire [31:0] wait_ring_low;
  wire [31:0] wait_ring_held;
  wire [31:0] wait_out_low;
  wire [31:0] wait_out_held;

  // access decode
  reg mapped;
  reg writable;
  reg ring_register;
  reg [31:0] rdata;
  wire size_range_error;
  wire access_error;

  assign addr_take = apb_psel && (!apb_penable || !addr_held_q);
  assign access_first = apb_psel && apb_penable && !pready_q && addr_held_q;
  assign read_first = access_first && !apb_pwrite;
  assign write_fire = pready_q && apb_psel && apb_penable && apb_pwrite && !pslverr_q;
  assign word_addr = paddr_q[15:2];

  // The address is taken in the setup phase, which APB holds for one cycle before
  // every access phase, so the input delay of PADDR stays off the read mux.
  // an access whose setup phase was lost to reset takes it in its first access
  // cycle instead, from the port that APB holds stable, and answers a cycle later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      paddr_q <= {(RSY_DD_APB_AW - 2) {1'b0}};
      addr_held_q <= 1'b0;
    end else begin
      if (addr_take) begin
        paddr_q <= apb_paddr[RSY_DD_APB_AW-1:2];
        addr_held_q <= 1'b1;
      end else if (pready_q) begin
        addr_held_q <= 1'b0;
      end
    end
  end

  assign idle = !enable_q && !job_busy;
  assign status = {job_halt_completion, job_halt_desc, job_abort_done, idle, job_busy};

  always @(*) begin
    mapped = 1'b1;
    writable = 1'b0;
    ring_register = 1'b0;
    rdata = 32'd0;
    case (word_addr)
      WA_ID: rdata = ID_VALUE;
      WA_CONFIG: rdata = CONFIG_VALUE;
      WA_CTRL: begin
        rdata[RSY_DD_CTRL_ENABLE] = enable_q;
        writable = 1'b1;
      end
      WA_STATUS: rdata[4:0] = status;
      WA_IRQ_STATUS: begin
        rdata[IRQ_W-1:0] = irq_status_q;
        writable = 1'b1;
      end
      WA_IRQ_ENABLE: begin
        rdata[IRQ_W-1:0] = irq_enable_q;
        writable = 1'b1;
      end
      WA_DESC_BASE_LO: begin
        rdata[31:RSY_DD_ALIGN_SHIFT] = base_lo_q;
        writable = 1'b1;
        ring_register = 1'b1;
      end
      WA_DESC_BASE_HI: begin
        rdata[BASE_HI_W-1:0] = base_hi_q;
        writable = 1'b1;
        ring_register = 1'b1;
      end
      WA_DESC_SIZE: begin
        rdata[RSY_DD_DSIZE_W-1:0] = size_q;
        writable = 1'b1;
        ring_register = 1'b1;
      end
      WA_DESC_TAIL: begin
        rdata[RSY_DD_DPTR_W-1:0] = tail_q;
        writable = 1'b1;
      end
      WA_DESC_HEAD: rdata[RSY_DD_DPTR_W-1:0] = job_head;
      WA_JOBS: rdata = jobs_q;
      WA_READ_ERRORS: rdata = read_errors_q;
      WA_WRITE_ERRORS: rdata = write_errors_q;
      WA_OUT_SAMPLES_LO: rdata = out_samples_low;
      WA_OUT_SAMPLES_HI: rdata = out_samples_held;
      WA_SAT_SAMPLES_LO: rdata = sat_samples_low;
      WA_SAT_SAMPLES_HI: rdata = sat_samples_held;
      WA_BUSY_LO: rdata = busy_low;
      WA_BUSY_HI: rdata = busy_held;
      WA_WAIT_RING_LO: rdata = wait_ring_low;
      WA_WAIT_RING_HI: rdata = wait_ring_held;
      WA_WAIT_OUT_LO: rdata = wait_out_low;
      WA_WAIT_OUT_HI: rdata = wait_out_held;
      default: mapped = 1'b0;
    endcase
  end

  // the whole written value counts, so 0x11 is out of range and not size 1
  assign size_range_error = (word_addr == WA_DESC_SIZE)
      && ((apb_pwdata[31:RSY_DD_DSIZE_W] != 0) || (apb_pwdata[RSY_DD_DSIZE_W-1:0] == 0));

  assign access_error = !mapped
      || (apb_pwrite && (!writable || (ring_register && !idle) || size_range_error));

  // response, one wait state, two for an access open across reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= 32'd0;
    end else begin
      pready_q <= access_first;
      if (access_first) begin
        pslverr_q <= access_error;
        prdata_q  <= (apb_pwrite || !mapped) ? 32'd0 : rdata;
      end
    end
  end

  assign apb_pready  = pready_q;
  assign apb_pslverr = pready_q && pslverr_q;
  assign apb_prdata  = prdata_q;

  // register writes
  wire write_ctrl;
  wire write_ring;

  assign write_ctrl = write_fire && (word_addr == WA_CTRL);
  assign write_ring = write_fire && ring_register;
  assign irq_events = {job_ev_abort_done, job_ev_halt, job_ev_error, job_ev_done};
  assign irq_clear  = (write_fire && (word_addr == WA_IRQ_STATUS)) ?
      apb_pwdata[IRQ_W-1:0] : {IRQ_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      abort_q      <= 1'b0;
      enable_set_q <= 1'b0;
      ring_write_q <= 1'b0;
      irq_status_q <= {IRQ_W{1'b0}};
      irq_enable_q <= {IRQ_W{1'b0}};
      base_lo_q    <= {BASE_LO_W{1'b0}};
      base_hi_q    <= {BASE_HI_W{1'b0}};
      size_q       <= RSY_DD_DESC_SIZE_RESET;
      tail_q       <= {RSY_DD_DPTR_W{1'b0}};
    end else begin
      abort_q      <= write_ctrl && apb_pwdata[RSY_DD_CTRL_ABORT];
      enable_set_q <= write_ctrl && apb_pwdata[RSY_DD_CTRL_ENABLE] && !apb_pwdata[RSY_DD_CTRL_ABORT];
      ring_write_q <= write_ring;
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;

      if (write_ctrl) begin
        enable_q <= apb_pwdata[RSY_DD_CTRL_ENABLE] && !apb_pwdata[RSY_DD_CTRL_ABORT];
      end
      if (write_fire && (word_addr == WA_IRQ_ENABLE)) begin
        irq_enable_q <= apb_pwdata[IRQ_W-1:0];
      end
      if (write_fire && (word_addr == WA_DESC_BASE_LO)) begin
        base_lo_q <= apb_pwdata[31:RSY_DD_ALIGN_SHIFT];
      end
      if (write_fire && (word_addr == WA_DESC_BASE_HI)) begin
        base_hi_q <= apb_pwdata[BASE_HI_W-1:0];
      end
      if (write_fire && (word_addr == WA_DESC_SIZE)) begin
        size_q <= apb_pwdata[RSY_DD_DSIZE_W-1:0];
      end
      if (write_ring) begin
        tail_q <= {RSY_DD_DPTR_W{1'b0}};
      end else if (write_fire && (word_addr == WA_DESC_TAIL)) begin
        tail_q <= apb_pwdata[RSY_DD_DPTR_W-1:0];
      end
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // A CTRL write that clears ENABLE is flagged in its PREADY cycle, so that no job
  // starts after it. The flag is decoded in the first access cycle, from inputs that
  // APB holds until PREADY, to keep the APB inputs off the start logic.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_clear_q <= 1'b0;
      tail_write_q   <= 1'b0;
    end else begin
      enable_clear_q <= access_first && apb_pwrite && (word_addr == WA_CTRL)
          && (!apb_pwdata[RSY_DD_CTRL_ENABLE] || apb_pwdata[RSY_DD_CTRL_ABORT]);
      tail_write_q   <= write_fire && (word_addr == WA_DESC_TAIL);
    end
  end

  // job counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_q         <= 32'd0;
      read_errors_q  <= 32'd0;
      write_errors_q <= 32'd0;
    end else begin
      if (job_ev_done) begin
        jobs_q <= jobs_q + 32'd1;
      end
      if (job_ev_read_error) begin
        read_errors_q <= read_errors_q + 32'd1;
      end
      if (job_ev_write_error) begin
        write_errors_q <= write_errors_q + 32'd1;
      end
    end
  end

  // 64-bit counters
  wire capture;

  assign capture = read_first && mapped;

  rsy_dd_regs_counter #(
    .INC_W(OUT_INC_W)
  ) u_out_samples (
    .clk    (clk),
    .rst_n  (rst_n),
    .inc    (out_wbeat ? OUT_STEP : {OUT_INC_W{1'b0}}),
    .capture(capture && (word_addr == WA_OUT_SAMPLES_LO)),
    .low    (out_samples_low),
    .held   (out_samples_held)
  );

  rsy_dd_regs_counter #(
    .INC_W(RSY_DD_SAT_INC_W)
  ) u_sat_samples (
    .clk    (clk),
    .rst_n  (rst_n),
    .inc    (out_sat_inc),
    .capture(capture && (word_addr == WA_SAT_SAMPLES_LO)),
    .low    (sat_samples_low),
    .held   (sat_samples_held)
  );

  // out_done comes a cycle after the record's B at the port, and job_active holds
  // through it, so that cycle is left out
  rsy_dd_regs_counter #(
    .INC_W(1)
  ) u_busy (
    .clk    (clk),
    .rst_n  (rst_n),
    .inc    (job_active && !out_done),
    .capture(capture && (word_addr == WA_BUSY_LO)),
    .low    (busy_low),
    .held   (busy_held)
  );

  rsy_dd_regs_counter #(
    .INC_W(1)
  ) u_wait_ring (
    .clk    (clk),
    .rst_n  (rst_n),
    .inc    (tree_wait_ring),
    .capture(capture && (word_addr == WA_WAIT_RING_LO)),
    .low    (wait_ring_low),
    .held   (wait_ring_held)
  );

  rsy_dd_regs_counter #(
    .INC_W(1)
  ) u_wait_out (
    .clk    (clk),
    .rst_n  (rst_n),
    .inc    (tree_wait_out),
    .capture(capture && (word_addr == WA_WAIT_OUT_LO)),
    .low    (wait_out_low),
    .held   (wait_out_held)
  );

  assign regs_enable       = enable_q;
  assign regs_abort        = abort_q;
  assign regs_enable_set   = enable_set_q;
  assign regs_enable_clear = enable_clear_q;
  assign regs_ring_write   = ring_write_q;
  assign regs_tail_write   = tail_write_q;
  assign regs_desc_base    = {base_hi_q, base_lo_q, {RSY_DD_ALIGN_SHIFT{1'b0}}};
  assign regs_desc_size    = size_q;
  assign regs_desc_tail    = tail_q;

endmodule

module rsy_regs_queue (
  clk,
  rst_n,
  write_fire,
  read_first,
  queue_hit,
  queue_index,
  queue_word,
  apb_pwdata,
  sched_q_idle,
  sched_q_busy,
  sched_q_drained,
  sched_q_abort_done,
  sched_q_desc_error,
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
  queue_mapped,
  queue_read_only,
  queue_ring_register,
  queue_range_error,
  queue_rdata,
  queue_idle,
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
  irq
);
  `include "rsy_params.vh"

  localparam QN = RSY_QUEUES;
  localparam CW = 3;

  // queue word offsets
  localparam [4:0] QA_CTRL = RSY_QR_CTRL[6:2];
  localparam [4:0] QA_STATUS = RSY_QR_STATUS[6:2];
  localparam [4:0] QA_DESC_BASE_LO = RSY_QR_DESC_BASE_LO[6:2];
  localparam [4:0] QA_DESC_BASE_HI = RSY_QR_DESC_BASE_HI[6:2];
  localparam [4:0] QA_DESC_SIZE = RSY_QR_DESC_SIZE[6:2];
  localparam [4:0] QA_DESC_TAIL = RSY_QR_DESC_TAIL[6:2];
  localparam [4:0] QA_DESC_HEAD = RSY_QR_DESC_HEAD[6:2];
  localparam [4:0] QA_QUANTUM = RSY_QR_QUANTUM[6:2];
  localparam [4:0] QA_CAND_BASE_LO = RSY_QR_CAND_BASE_LO[6:2];
  localparam [4:0] QA_CAND_BASE_HI = RSY_QR_CAND_BASE_HI[6:2];
  localparam [4:0] QA_CAND_SIZE = RSY_QR_CAND_SIZE[6:2];
  localparam [4:0] QA_CAND_HEAD = RSY_QR_CAND_HEAD[6:2];
  localparam [4:0] QA_CAND_TAIL = RSY_QR_CAND_TAIL[6:2];
  localparam [4:0] QA_QUOTA_SPECTRUM = RSY_QR_QUOTA_SPECTRUM[6:2];
  localparam [4:0] QA_QUOTA_INTERVAL = RSY_QR_QUOTA_INTERVAL[6:2];
  localparam [4:0] QA_IRQ_STATUS = RSY_QR_IRQ_STATUS[6:2];
  localparam [4:0] QA_IRQ_ENABLE = RSY_QR_IRQ_ENABLE[6:2];
  localparam [4:0] QA_JOBS = RSY_QR_JOBS[6:2];
  localparam [4:0] QA_BINS_LO = RSY_QR_BINS_LO[6:2];
  localparam [4:0] QA_BINS_HI = RSY_QR_BINS_HI[6:2];
  localparam [4:0] QA_RECORDS = RSY_QR_RECORDS[6:2];
  localparam [4:0] QA_DROP_SPECTRUM = RSY_QR_DROP_SPECTRUM[6:2];
  localparam [4:0] QA_DROP_INTERVAL = RSY_QR_DROP_INTERVAL[6:2];
  localparam [4:0] QA_READ_ERRORS = RSY_QR_READ_ERRORS[6:2];
  localparam [4:0] QA_WRITE_ERRORS = RSY_QR_WRITE_ERRORS[6:2];

  input wire clk;
  input wire rst_n;
  input wire write_fire;
  input wire read_first;
  input wire queue_hit;
  input wire [RSY_QW-1:0] queue_index;
  input wire [4:0] queue_word;
  input wire [RSY_APB_DW-1:0] apb_pwdata;
  input wire [QN-1:0] sched_q_idle;
  input wire [QN-1:0] sched_q_busy;
  input wire [QN-1:0] sched_q_drained;
  input wire [QN-1:0] sched_q_abort_done;
  input wire [QN-1:0] sched_q_desc_error;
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
  output reg queue_mapped;
  output reg queue_read_only;
  output reg queue_ring_register;
  output reg queue_range_error;
  output reg [31:0] queue_rdata;
  output wire [QN-1:0] queue_idle;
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
  output wire [QN-1:0] irq;

  // control and status
  reg [QN-1:0] enable_q;
  reg [QN-1:0] drain_q;
  reg [QN-1:0] abort_pulse_q;
  reg [QN-1:0] ring_reset_q;
  reg [QN-1:0] cand_reset_q;
  reg [QN-1:0] abort_done_q;
  reg [QN-1:0] abort_done_seen_q;
  reg [QN-1:0] drained_seen_q;
  reg [QN-1:0] desc_error_seen_q;
  reg [QN-1:0] halt_desc_q;
  reg [QN-1:0] halt_cmpl_q;
  reg [3:0] irq_status_q[0:QN-1];
  reg [3:0] irq_enable_q[0:QN-1];
  reg [15:0] records_high_q;
  wire [5:0] queue_status[0:QN-1];

  // rings and quotas
  reg [25:0] desc_base_lo_q[0:QN-1];
  reg [7:0] desc_base_hi_q[0:QN-1];
  reg [RSY_DSIZE_W-1:0] desc_size_q[0:QN-1];
  reg [RSY_DPTR_W-1:0] desc_tail_q[0:QN-1];
  reg [RSY_DPTR_W-1:0] desc_head_q[0:QN-1];
  reg [RSY_QUANTUM_W-1:0] quantum_q[0:QN-1];
  reg [25:0] cand_base_lo_q[0:QN-1];
  reg [7:0] cand_base_hi_q[0:QN-1];
  reg [RSY_CSIZE_W-1:0] cand_size_q[0:QN-1];
  reg [RSY_CPTR_W-1:0] cand_head_q[0:QN-1];
  reg [RSY_CPTR_W-1:0] cand_tail_q[0:QN-1];
  reg [RSY_QUOTA_W-1:0] quota_spectrum_q[0:QN-1];
  reg [RSY_QUOTA_W-1:0] quota_interval_q[0:QN-1];

  // counters
  reg [31:0] jobs_q[0:QN-1];
  reg [31:0] records_q[0:QN-1];
  reg [31:0] drop_spectrum_q[0:QN-1];
  reg [31:0] drop_interval_q[0:QN-1];
  reg [31:0] read_errors_q[0:QN-1];
  reg [31:0] write_errors_q[0:QN-1];
  wire [31:0] bins_low[0:QN-1];
  wire [31:0] bins_held[0:QN-1];

  // read decode
  always @(*) begin
    queue_mapped = 1'b1;
    queue_read_only = 1'b0;
    queue_ring_register = 1'b0;
    queue_range_error = 1'b0;
    queue_rdata = 32'd0;
    case (queue_word)
      QA_CTRL: queue_rdata = {30'd0, drain_q[queue_index], enable_q[queue_index]};
      QA_STATUS: begin
        queue_rdata = {26'd0, queue_status[queue_index]};
        queue_read_only = 1'b1;
      end
      QA_DESC_BASE_LO: begin
        queue_rdata = {desc_base_lo_q[queue_index], 6'd0};
        queue_ring_register = 1'b1;
      end
      QA_DESC_BASE_HI: begin
        queue_rdata = {24'd0, desc_base_hi_q[queue_index]};
        queue_ring_register = 1'b1;
      end
      QA_DESC_SIZE: begin
        queue_rdata = {{(32 - RSY_DSIZE_W) {1'b0}}, desc_size_q[queue_index]};
        queue_ring_register = 1'b1;
        queue_range_error = (apb_pwdata < 32'd1) || (apb_pwdata > 32'd15);
      end
      QA_DESC_TAIL: queue_rdata = {{(32 - RSY_DPTR_W) {1'b0}}, desc_tail_q[queue_index]};
      QA_DESC_HEAD: begin
        queue_rdata = {{(32 - RSY_DPTR_W) {1'b0}}, desc_head_q[queue_index]};
        queue_read_only = 1'b1;
      end
      QA_QUANTUM: queue_rdata = {{(32 - RSY_QUANTUM_W) {1'b0}}, quantum_q[queue_index]};
      QA_CAND_BASE_LO: begin
        queue_rdata = {cand_base_lo_q[queue_index], 6'd0};
        queue_ring_register = 1'b1;
      end
      QA_CAND_BASE_HI: begin
        queue_rdata = {24'd0, cand_base_hi_q[queue_index]};
        queue_ring_register = 1'b1;
      end
      QA_CAND_SIZE: begin
        queue_rdata = {{(32 - RSY_CSIZE_W) {1'b0}}, cand_size_q[queue_index]};
        queue_ring_register = 1'b1;
        queue_range_error = (apb_pwdata < 32'd2) || (apb_pwdata > 32'd24);
      end
      QA_CAND_HEAD: queue_rdata = cand_head_q[queue_index];
      QA_CAND_TAIL: begin
        queue_rdata = cand_tail_q[queue_index];
        queue_read_only = 1'b1;
      end
      QA_QUOTA_SPECTRUM: queue_rdata = {{(32 - RSY_QUOTA_W) {1'b0}}, quota_spectrum_q[queue_index]};
      QA_QUOTA_INTERVAL: queue_rdata = {{(32 - RSY_QUOTA_W) {1'b0}}, quota_interval_q[queue_index]};
      QA_IRQ_STATUS: queue_rdata = {28'd0, irq_status_q[queue_index]};
      QA_IRQ_ENABLE: queue_rdata = {28'd0, irq_enable_q[queue_index]};
      QA_JOBS: begin
        queue_rdata = jobs_q[queue_index];
        queue_read_only = 1'b1;
      end
      QA_BINS_LO: begin
        queue_rdata = bins_low[queue_index];
        queue_read_only = 1'b1;
      end
      QA_BINS_HI: begin
        queue_rdata = bins_held[queue_index];
        queue_read_only = 1'b1;
      end
      QA_RECORDS: begin
        queue_rdata = records_q[queue_index];
        queue_read_only = 1'b1;
      end
      QA_DROP_SPECTRUM: begin
        queue_rdata = drop_spectrum_q[queue_index];
        queue_read_only = 1'b1;
      end
      QA_DROP_INTERVAL: begin
        queue_rdata = drop_interval_q[queue_index];
        queue_read_only = 1'b1;
      end
      QA_READ_ERRORS: begin
        queue_rdata = read_errors_q[queue_index];
        queue_read_only = 1'b1;
      end
      QA_WRITE_ERRORS: begin
        queue_rdata = write_errors_q[queue_index];
        queue_read_only = 1'b1;
      end
      default: queue_mapped = 1'b0;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_high_q <= 16'd0;
    end else begin
      records_high_q <= cmpl_records[31:16];
    end
  end

  // per-queue registers
  genvar queue;
  generate
    for (queue = 0; queue < QN; queue = queue + 1) begin : g_queue
      wire selected;
      wire write_here;
      wire read_bins_lo;
      wire ctrl_write;
      wire abort_write;
      wire desc_ring_write;
      wire cand_ring_write;
      wire cmpl_here;
      wire filt_here;
      wire abort_done_event;
      wire desc_error_event;
      wire drained_event;
      wire halt_desc_next;
      wire halt_cmpl_next;
      wire error_event;
      wire [3:0] irq_event;
      reg [15:0] tail_low_q;
      reg tail_carry_q;
      reg tail_high_step_q;
      wire [16:0] tail_low_next;
      wire [15:0] tail_high_next;

      assign selected = queue_hit && (queue_index == queue);
      assign write_here = write_fire && selected;
      assign read_bins_lo = read_first && selected && (queue_word == QA_BINS_LO);
      assign ctrl_write = write_here && (queue_word == QA_CTRL);
      assign abort_write = ctrl_write && apb_pwdata[RSY_QC_ABORT];
      assign desc_ring_write = write_here && ((queue_word == QA_DESC_BASE_LO)
                                           || (queue_word == QA_DESC_BASE_HI)
                                           || (queue_word == QA_DESC_SIZE));
      assign cand_ring_write = write_here && ((queue_word == QA_CAND_BASE_LO)
                                           || (queue_word == QA_CAND_BASE_HI)
                                           || (queue_word == QA_CAND_SIZE));
      assign cmpl_here = cmpl_valid && (cmpl_queue == queue);
      assign filt_here = filt_count_valid && (filt_count_queue == queue);

      assign abort_done_event = sched_q_abort_done[queue] && !abort_done_seen_q[queue];
      assign drained_event = sched_q_drained[queue] && !drained_seen_q[queue];
      // Status inputs are taken on their rising edge, so a level which outlives
      // a clearing write does not set the bit again.
      assign desc_error_event = sched_q_desc_error[queue] && !desc_error_seen_q[queue];
      assign halt_desc_next = desc_error_event || (halt_desc_q[queue] && !desc_ring_write);
      assign halt_cmpl_next = (cmpl_here && cmpl_halt) || (halt_cmpl_q[queue] && !desc_ring_write);
      assign error_event = (halt_desc_next && !halt_desc_q[queue])
                        || (halt_cmpl_next && !halt_cmpl_q[queue]);
      assign irq_event = {abort_done_event, drained_event, error_event, cmpl_here};

      assign queue_idle[queue] = !enable_q[queue] && sched_q_idle[queue];
      assign queue_status[queue] = {
        halt_cmpl_q[queue],
        halt_desc_q[queue],
        abort_done_q[queue],
        sched_q_drained[queue],
        queue_idle[queue],
        sched_q_busy[queue]
      };

      // control and status
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          enable_q[queue] <= 1'b0;
          drain_q[queue] <= 1'b0;
          abort_pulse_q[queue] <= 1'b0;
          ring_reset_q[queue] <= 1'b0;
          cand_reset_q[queue] <= 1'b0;
          abort_done_q[queue] <= 1'b0;
          abort_done_seen_q[queue] <= 1'b0;
          drained_seen_q[queue] <= 1'b0;
          desc_error_seen_q[queue] <= 1'b0;
          halt_desc_q[queue] <= 1'b0;
          halt_cmpl_q[queue] <= 1'b0;
          irq_status_q[queue] <= 4'd0;
          irq_enable_q[queue] <= 4'd0;
        end else begin
          abort_pulse_q[queue] <= abort_write;
          ring_reset_q[queue] <= desc_ring_write;
          cand_reset_q[queue] <= cand_ring_write;
          abort_done_seen_q[queue] <= sched_q_abort_done[queue];
          drained_seen_q[queue] <= sched_q_drained[queue];
          desc_error_seen_q[queue] <= sched_q_desc_error[queue];
          halt_desc_q[queue] <= halt_desc_next;
          halt_cmpl_q[queue] <= halt_cmpl_next;

          if (ctrl_write) begin
            enable_q[queue] <= apb_pwdata[RSY_QC_ENABLE];
            drain_q[queue]  <= apb_pwdata[RSY_QC_DRAIN];
          end

          // the done event wins over a clearing write in the same cycle
          if (abort_done_event) begin
            abort_done_q[queue] <= 1'b1;
          end else if (abort_write || (ctrl_write && apb_pwdata[RSY_QC_ENABLE])) begin
            abort_done_q[queue] <= 1'b0;
          end

          if (write_here && (queue_word == QA_IRQ_STATUS)) begin
            irq_status_q[queue] <= (irq_status_q[queue] & ~apb_pwdata[3:0]) | irq_event;
          end else begin
            irq_status_q[queue] <= irq_status_q[queue] | irq_event;
          end
          if (write_here && (queue_word == QA_IRQ_ENABLE)) begin
            irq_enable_q[queue] <= apb_pwdata[3:0];
          end
        end
      end

      // ring and quota registers
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          desc_base_lo_q[queue] <= 26'd0;
          desc_base_hi_q[queue] <= 8'd0;
          desc_size_q[queue] <= 4'd1;
          desc_tail_q[queue] <= {RSY_DPTR_W{1'b0}};
          desc_head_q[queue] <= {RSY_DPTR_W{1'b0}};
          quantum_q[queue] <= RSY_QUANTUM_RESET;
          cand_base_lo_q[queue] <= 26'd0;
          cand_base_hi_q[queue] <= 8'd0;
          cand_size_q[queue] <= 5'd2;
          cand_head_q[queue] <= {RSY_CPTR_W{1'b0}};
          cand_tail_q[queue] <= {RSY_CPTR_W{1'b0}};
          quota_spectrum_q[queue] <= {RSY_QUOTA_W{1'b0}};
          quota_interval_q[queue] <= {RSY_QUOTA_W{1'b0}};
        end else begin
          if (write_here) begin
            case (queue_word)
              QA_DESC_BASE_LO: desc_base_lo_q[queue] <= apb_pwdata[31:6];
              QA_DESC_BASE_HI: desc_base_hi_q[queue] <= apb_pwdata[7:0];
              QA_DESC_SIZE: desc_size_q[queue] <= apb_pwdata[RSY_DSIZE_W-1:0];
              QA_QUANTUM: quantum_q[queue] <= apb_pwdata[RSY_QUANTUM_W-1:0];
              QA_CAND_BASE_LO: cand_base_lo_q[queue] <= apb_pwdata[31:6];
              QA_CAND_BASE_HI: cand_base_hi_q[queue] <= apb_pwdata[7:0];
              QA_CAND_SIZE: cand_size_q[queue] <= apb_pwdata[RSY_CSIZE_W-1:0];
              QA_CAND_HEAD: cand_head_q[queue] <= apb_pwdata;
              QA_QUOTA_SPECTRUM: quota_spectrum_q[queue] <= apb_pwdata[RSY_QUOTA_W-1:0];
              QA_QUOTA_INTERVAL: quota_interval_q[queue] <= apb_pwdata[RSY_QUOTA_W-1:0];
              default: ;
            endcase
          end

          if (desc_ring_write) begin
            desc_tail_q[queue] <= {RSY_DPTR_W{1'b0}};
          end else if (write_here && (queue_word == QA_DESC_TAIL)) begin
            desc_tail_q[queue] <= apb_pwdata[RSY_DPTR_W-1:0];
          end

          if (desc_ring_write) begin
            desc_head_q[queue] <= {RSY_DPTR_W{1'b0}};
          end else if (cmpl_here) begin
            desc_head_q[queue] <= desc_head_q[queue] + 1'b1;
          end

          if (cand_ring_write) begin
            cand_head_q[queue] <= {RSY_CPTR_W{1'b0}};
            cand_tail_q[queue] <= {RSY_CPTR_W{1'b0}};
          end else if (tail_high_step_q) begin
            cand_tail_q[queue] <= {tail_high_next, tail_low_q};
          end
        end
      end

      // The tail adds its low half in the completion cycle and its high half one
      // cycle later, and CAND_TAIL shows both at once, a cycle after the DONE event.
      assign tail_low_next = {1'b0, tail_low_q} + {1'b0, cmpl_records[15:0]};
      assign tail_high_next = cand_tail_q[queue][31:16] + records_high_q + {15'd0, tail_carry_q};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tail_low_q <= 16'd0;
          tail_carry_q <= 1'b0;
          tail_high_step_q <= 1'b0;
        end else if (cand_ring_write) begin
          tail_low_q <= 16'd0;
          tail_carry_q <= 1'b0;
          tail_high_step_q <= 1'b0;
        end else begin
          tail_high_step_q <= cmpl_select[queue];
          if (cmpl_select[queue]) begin
            tail_low_q <= tail_low_next[15:0];
            tail_carry_q <= tail_low_next[16];
          end
        end
      end

      // queue counters
      rsy_regs_counter u_bins (
        .clk    (clk),
        .rst_n  (rst_n),
        .step   (filt_here && filt_count_bin),
        .capture(read_bins_lo),
        .low    (bins_low[queue]),
        .held   (bins_held[queue])
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          jobs_q[queue] <= 32'd0;
          records_q[queue] <= 32'd0;
          drop_spectrum_q[queue] <= 32'd0;
          drop_interval_q[queue] <= 32'd0;
          read_errors_q[queue] <= 32'd0;
          write_errors_q[queue] <= 32'd0;
        end else begin
          if (cmpl_here) begin
            jobs_q[queue] <= jobs_q[queue] + 1'b1;
          end
          if (cmpl_here && cmpl_read_error) begin
            read_errors_q[queue] <= read_errors_q[queue] + 1'b1;
          end
          if (wr_error_valid && (wr_error_queue == queue)) begin
            write_errors_q[queue] <= write_errors_q[queue] + 1'b1;
          end
          if (filt_here) begin
            records_q[queue] <= records_q[queue] + {{(32 - CW) {1'b0}}, filt_count_accept};
            drop_spectrum_q[queue] <= drop_spectrum_q[queue]
                                    + {{(32 - CW) {1'b0}}, filt_count_drop_spectrum};
            drop_interval_q[queue] <= drop_interval_q[queue]
                                    + {{(32 - CW) {1'b0}}, filt_count_drop_interval};
          end
        end
      end

      // outputs
      assign cand_q_enable[queue] = enable_q[queue];
      assign cand_q_drain[queue] = drain_q[queue];
      assign cand_q_abort[queue] = abort_pulse_q[queue];
      assign cand_q_ring_reset[queue] = ring_reset_q[queue];
      assign cand_q_desc_base[queue*RSY_AXI_AW+:RSY_AXI_AW] = {
        desc_base_hi_q[queue], desc_base_lo_q[queue], 6'd0
      };
      assign cand_q_desc_size[queue*RSY_DSIZE_W+:RSY_DSIZE_W] = desc_size_q[queue];
      assign cand_q_desc_tail[queue*RSY_DPTR_W+:RSY_DPTR_W] = desc_tail_q[queue];
      assign cand_q_quantum[queue*RSY_QUANTUM_W+:RSY_QUANTUM_W] = quantum_q[queue];
      assign cand_q_quota[queue*RSY_QUOTA_W+:RSY_QUOTA_W] = quota_spectrum_q[queue];
      assign cand_q_halt[queue] = halt_cmpl_q[queue];
      assign regs_q_cand_base[queue*RSY_AXI_AW+:RSY_AXI_AW] = {
        cand_base_hi_q[queue], cand_base_lo_q[queue], 6'd0
      };
      assign regs_q_cand_size[queue*RSY_CSIZE_W+:RSY_CSIZE_W] = cand_size_q[queue];
      assign regs_q_cand_head[queue*RSY_CPTR_W+:RSY_CPTR_W] = cand_head_q[queue];
      assign regs_q_cand_tail[queue*RSY_CPTR_W+:RSY_CPTR_W] = cand_tail_q[queue];
      assign regs_q_cand_reset[queue] = cand_reset_q[queue];
      assign regs_q_quota_interval[queue*RSY_QUOTA_W+:RSY_QUOTA_W] = quota_interval_q[queue];
      assign irq[queue] = |(irq_status_q[queue] & irq_enable_q[queue]);
    end
  endgenerate

endmodule

module rsy_dd_job (
  clk,
  rst_n,
  regs_enable,
  regs_abort,
  regs_enable_set,
  regs_enable_clear,
  regs_ring_write,
  regs_tail_write,
  regs_desc_base,
  regs_desc_size,
  regs_desc_tail,
  fetch_desc_ack,
  rtn_desc_valid,
  rtn_desc_data,
  rtn_desc_resp,
  rtn_desc_last,
  fetch_range,
  fetch_table_error,
  fetch_rows_idle,
  fetch_idle,
  rtn_row_error,
  out_write_error,
  out_record_offer,
  out_done,
  out_done_resp,
  out_writes_idle,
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
  job_start,
  job_active,
  job_invalid,
  job_stop,
  job_status,
  job_in_base,
  job_out_base,
  job_table_base,
  job_in_pitch,
  job_out_pitch,
  job_len,
  job_tout,
  job_c,
  job_s,
  job_k,
  job_shift,
  job_narrow,
  job_table,
  job_tag,
  job_desc_addr,
  job_next_table,
  job_next_table_base,
  job_next_c,
  job_next_discard,
  job_next_wait,
  job_desc_req,
  job_desc_addr_req
);
  `include "rsy_dd_params.vh"

  localparam AW = RSY_DD_AXI_AW;
  localparam DW = RSY_DD_AXI_DW;
  localparam PTR_W = RSY_DD_DPTR_W;
  localparam LW = RSY_DD_LEN_W;
  localparam PW = RSY_DD_PITCH_W;
  localparam KW = RSY_DD_K_W;
  localparam SW = RSY_DD_STATUS_W;
  localparam AS = RSY_DD_ALIGN_SHIFT;
  localparam BEAT_WORDS = DW / 32;
  localparam DESC_W = RSY_DD_DESC_BYTES * 8;
  localparam USED_WORDS = RSY_DD_DW_TAG + 1;
  localparam [PTR_W-1:0] PTR_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire regs_abort;
  input wire regs_enable_set;
  input wire regs_enable_clear;
  input wire regs_ring_write;
  input wire regs_tail_write;
  input wire [AW-1:0] regs_desc_base;
  input wire [RSY_DD_DSIZE_W-1:0] regs_desc_size;
  input wire [PTR_W-1:0] regs_desc_tail;
  input wire fetch_desc_ack;
  input wire rtn_desc_valid;
  input wire [DW-1:0] rtn_desc_data;
  input wire [1:0] rtn_desc_resp;
  input wire rtn_desc_last;
  input wire fetch_range;
  input wire fetch_table_error;
  input wire fetch_rows_idle;
  input wire fetch_idle;
  input wire rtn_row_error;
  input wire out_write_error;
  input wire out_record_offer;
  input wire out_done;
  input wire [1:0] out_done_resp;
  input wire out_writes_idle;
  output reg [PTR_W-1:0] job_head;
  output reg job_busy;
  output reg job_abort_done;
  output reg job_halt_desc;
  output reg job_halt_completion;
  output reg job_ev_done;
  output reg job_ev_error;
  output reg job_ev_halt;
  output reg job_ev_abort_done;
  output reg job_ev_read_error;
  output reg job_ev_write_error;
  output reg job_start;
  output reg job_active;
  output reg job_invalid;
  output wire job_stop;
  output wire [SW-1:0] job_status;
  output reg [AW-1:0] job_in_base;
  output reg [AW-1:0] job_out_base;
  output reg [AW-1:0] job_table_base;
  output reg [PW-1:0] job_in_pitch;
  output reg [PW-1:0] job_out_pitch;
  output reg [LW-1:0] job_len;
  output reg [LW-1:0] job_tout;
  output reg [3:0] job_c;
  output reg [3:0] job_s;
  output reg [KW-1:0] job_k;
  output reg [RSY_DD_SHIFT_W-1:0] job_shift;
  output reg job_narrow;
  output reg job_table;
  output reg [RSY_DD_JTAG_W-1:0] job_tag;
  output reg [AW-1:0] job_desc_addr;
  output wire job_next_table;
  output wire [AW-1:0] job_next_table_base;
  output wire [3:0] job_next_c;
  output reg job_next_discard;
  output wire job_next_wait;
  output reg job_desc_req;
  output reg [AW-1:0] job_desc_addr_req;

  // ring pointers
  reg [PTR_W-1:0] fetch_ptr_q;
  reg [PTR_W-1:0] desc_index_q;

  // descriptor read and hold
  reg prep_q;
  reg [PTR_W-1:0] slot_q;
  reg desc_out_q;
  reg offered_q;
  reg stale_q;
  reg beat_q;
  reg beat_error_q;
  reg held_q;
  reg held_valid_q;

  // running job status
  reg abort_delay_q;
  reg abort_flag_q;
  reg read_flag_q;
  reg range_flag_q;
  reg write_flag_q;
  reg record_q;
  reg stop_q;

  // abort
  reg abort_busy_q;

  // the reserved words and bits of a descriptor are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  reg [USED_WORDS*32-1:0] desc_q;
  wire [DESC_W-1:0] beat_spread;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [AW-1:0] desc_in_base;
  wire [AW-1:0] desc_out_base;
  wire [AW-1:0] desc_table_base;
  wire [PW-1:0] desc_in_pitch;
  wire [PW-1:0] desc_out_pitch;
  wire [LW-1:0] desc_len;
  wire [LW-1:0] desc_tout;
  wire [3:0] desc_c;
  wire [3:0] desc_s;
  wire [KW-1:0] desc_k;
  wire [RSY_DD_SHIFT_FIELD_W-1:0] desc_shift;
  wire desc_narrow;
  wire desc_table;
  wire [RSY_DD_JTAG_W-1:0] desc_tag;

  wire ctrl_event;
  wire halted;
  wire [PTR_W-1:0] size_mask;
  wire [PTR_W-1:0] fetch_gap;
  wire [PTR_W-1:0] desc_gap;
  wire fetch_posted;
  wire read_pending;
  wire desc_live;
  wire pull;
  wire stale_set;
  wire stale_clear;
  wire [AW-1:0] fetch_addr;
  wire fetch_go;
  wire desc_stop;
  wire beat_drop;
  wire beat_take;
  wire read_end;
  wire read_bad;
  wire read_ok;
  wire read_fail;
  wire check_busy;
  wire check_done;
  wire check_valid;
  wire hold;
  wire start_go;
  wire done;
  wire done_error;
  wire ev_read;
  wire live_read;
  wire live_range;
  wire live_write;
  wire abort_idle;

  assign ctrl_event = regs_abort || regs_ring_write;
  assign halted = job_halt_desc || job_halt_completion;

  // descriptor fields
  assign desc_in_base = {
    desc_q[RSY_DD_DW_IN_HI*32+:AW-32], desc_q[RSY_DD_DW_IN_LO*32+:32]
  };
  assign desc_out_base = {
    desc_q[RSY_DD_DW_OUT_HI*32+:AW-32], desc_q[RSY_DD_DW_OUT_LO*32+:32]
  };
  assign desc_table_base = {
    desc_q[RSY_DD_DW_TABLE_HI*32+:AW-32], desc_q[RSY_DD_DW_TABLE_LO*32+:32]
  };
  assign desc_in_pitch = desc_q[RSY_DD_DW_IN_PITCH*32+:PW];
  assign desc_out_pitch = desc_q[RSY_DD_DW_OUT_PITCH*32+:PW];
  assign desc_len = desc_q[RSY_DD_DW_LEN*32+:LW];
  assign desc_tout = desc_q[RSY_DD_DW_TOUT*32+:LW];
  assign desc_c = desc_q[RSY_DD_DW_SHAPE*32+RSY_DD_SF_C+:4];
  assign desc_s = desc_q[RSY_DD_DW_SHAPE*32+RSY_DD_SF_S+:4];
  assign desc_k = desc_q[RSY_DD_DW_SHAPE*32+RSY_DD_SF_K+:KW];
  assign desc_shift = desc_q[RSY_DD_DW_SHAPE*32+RSY_DD_SF_SHIFT+:RSY_DD_SHIFT_FIELD_W];
  assign desc_narrow = desc_q[RSY_DD_DW_SHAPE*32+RSY_DD_SF_NARROW];
  assign desc_table = desc_q[RSY_DD_DW_SHAPE*32+RSY_DD_SF_TABLE];
  assign desc_tag = desc_q[RSY_DD_DW_TAG*32+:RSY_DD_JTAG_W];

  // posted slots: tail minus index from 1 to the ring size, in 16-bit arithmetic
  assign size_mask = ~({PTR_W{1'b1}} << regs_desc_size);
  assign fetch_gap = regs_desc_tail - fetch_ptr_q - PTR_ONE;
  assign desc_gap = regs_desc_tail - desc_index_q - PTR_ONE;
  assign fetch_posted = (fetch_gap & ~size_mask) == {PTR_W{1'b0}};

  // a descriptor read, validated or held, that the tail no longer posts is withdrawn
  assign read_pending = job_desc_req || offered_q || desc_out_q;
  assign desc_live = prep_q || read_pending || check_busy || held_q;
  assign pull = desc_live && ((desc_gap & ~size_mask) != {PTR_W{1'b0}});

  // descriptor request
  assign fetch_addr = regs_desc_base + {{(AW - PTR_W - AS) {1'b0}}, slot_q, {AS{1'b0}}};
  assign fetch_go = regs_enable && !halted && !abort_busy_q && !ctrl_event && fetch_posted
      && !prep_q && !job_desc_req && !desc_out_q && !check_busy && !held_q && !stale_q;

  // a request whose AR has not been offered is withdrawn when fetching stops; one
  // already offered is still accepted, even after a withdrawal, and a request made
  // again for the same slot meanwhile is answered by that read
  assign desc_stop = !regs_enable || halted || abort_busy_q || ctrl_event || done_error || pull;

  // A read that may still return after an abort or a withdrawal is dropped. Whether
  // a withdrawn request reached the AR channel is not known here, so offered_q
  // stands for it until the acceptance or until the fetch shows no AR, and no read
  // starts while a dropped one may still come.
  assign stale_set = regs_abort || (pull && read_pending);
  assign stale_clear = read_end || (!job_desc_req && !desc_out_q && fetch_idle);

  // the slot is masked a cycle ahead of the address add
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_q <= 1'b0;
      slot_q <= {PTR_W{1'b0}};
      job_desc_req <= 1'b0;
      job_desc_addr_req <= {AW{1'b0}};
      desc_out_q <= 1'b0;
      offered_q <= 1'b0;
      stale_q <= 1'b0;
    end else begin
      prep_q <= fetch_go;
      if (fetch_go) begin
        slot_q <= fetch_ptr_q & size_mask;
      end

      // the address loads with every prepared read, as no read or held descriptor
      // needs the old one then, which keeps the withdrawal compare off its enable
      if (prep_q) begin
        job_desc_addr_req <= fetch_addr;
      end

      if (prep_q && !desc_stop && !desc_out_q && !fetch_desc_ack) begin
        job_desc_req <= 1'b1;
      end else if (fetch_desc_ack) begin
        job_desc_req <= 1'b0;
      end else if (desc_stop) begin
        job_desc_req <= 1'b0;
      end

      if (fetch_desc_ack) begin
        desc_out_q <= 1'b1;
      end else if (read_end) begin
        desc_out_q <= 1'b0;
      end

      if (fetch_desc_ack || (!job_desc_req && fetch_idle)) begin
        offered_q <= 1'b0;
      end else if (job_desc_req) begin
        offered_q <= 1'b1;
      end

      if (stale_clear) begin
        stale_q <= 1'b0;
      end else if (stale_set) begin
        stale_q <= 1'b1;
      end
    end
  end

  // descriptor beats
  assign beat_drop = stale_q || ctrl_event || pull;
  assign beat_take = rtn_desc_valid && !beat_drop;
  assign beat_spread = {RSY_DD_DESC_BEATS{rtn_desc_data}};
  assign read_end = rtn_desc_valid && rtn_desc_last;
  assign read_bad = beat_error_q || (rtn_desc_resp == RSY_DD_RESP_SLVERR)
      || (rtn_desc_resp == RSY_DD_RESP_DECERR);
  assign read_ok = read_end && !beat_drop && !read_bad;
  // an abort in the cycle of the last beat drops the data but not the error, as the
  // read had returned at the port before the write's PREADY
  assign read_fail = read_end && !stale_q && read_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= 1'b0;
      beat_error_q <= 1'b0;
    end else if (rtn_desc_valid) begin
      beat_q <= rtn_desc_last ? 1'b0 : !beat_q;
      beat_error_q <= !rtn_desc_last && read_bad;
    end
  end

  genvar word;
  generate
    for (word = 0; word < USED_WORDS; word = word + 1) begin : g_word
      localparam [31:0] WORD_BEAT = word / BEAT_WORDS;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          desc_q[word*32+:32] <= 32'd0;
        end else if (beat_take && (beat_q == WORD_BEAT[0])) begin
          desc_q[word*32+:32] <= beat_spread[word*32+:32];
        end
      end
    end
  endgenerate

  // validation
  rsy_dd_job_check u_check (
    .clk                (clk),
    .rst_n              (rst_n),
    .check_start        (read_ok),
    .check_kill         (ctrl_event || pull),
    .desc_in_base_low   (desc_in_base[AS-1:0]),
    .desc_out_base_low  (desc_out_base[AS-1:0]),
    .desc_table_base_low(desc_table_base[AS-1:0]),
    .desc_in_pitch      (desc_in_pitch),
    .desc_out_pitch     (desc_out_pitch),
    .desc_len           (desc_len),
    .desc_tout          (desc_tout),
    .desc_c             (desc_c),
    .desc_s             (desc_s),
    .desc_k             (desc_k),
    .desc_shift         (desc_shift),
    .desc_narrow        (desc_narrow),
    .desc_table         (desc_table),
    .check_busy         (check_busy),
    .check_done         (check_done),
    .check_valid        (check_valid)
  );

  // held descriptor and fetch pointer
  // regs_enable falls only after the PREADY cycle of the CTRL write that clears it, so
  // that cycle is blocked by its own flag
  assign hold = check_done && !ctrl_event && !pull;
  assign start_go = held_q && !job_active && regs_enable && !regs_enable_clear && !halted
      && !abort_busy_q && !ctrl_event && !pull && fetch_rows_idle;

  assign job_next_table = held_q && held_valid_q && desc_table;
  assign job_next_table_base = desc_table_base;
  assign job_next_c = desc_c;

  // A write can discard the held descriptor in the cycle after its PREADY, a cycle before
  // job_next_table falls, so the held table read waits in that cycle. Every DESC_TAIL
  // write counts, which keeps the withdrawal compare off the AR channel.
  assign job_next_wait = held_q && (ctrl_event || regs_tail_write);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ptr_q <= {PTR_W{1'b0}};
      desc_index_q <= {PTR_W{1'b0}};
      held_q <= 1'b0;
      held_valid_q <= 1'b0;
      job_next_discard <= 1'b0;
    end else begin
      if (regs_ring_write) begin
        fetch_ptr_q <= {PTR_W{1'b0}};
      end else if ((regs_abort || pull) && held_q) begin
        fetch_ptr_q <= desc_index_q;
      end else if (hold) begin
        fetch_ptr_q <= fetch_ptr_q + PTR_ONE;
      end

      if (fetch_go) begin
        desc_index_q <= fetch_ptr_q;
      end

      if (ctrl_event || pull || start_go) begin
        held_q <= 1'b0;
      end else if (hold) begin
        held_q <= 1'b1;
        held_valid_q <= check_valid;
      end

      job_next_discard <= (ctrl_event || pull) && held_q;
    end
  end

  // running job configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_start <= 1'b0;
      job_active <= 1'b0;
      job_invalid <= 1'b0;
      job_in_base <= {AW{1'b0}};
      job_out_base <= {AW{1'b0}};
      job_table_base <= {AW{1'b0}};
      job_in_pitch <= {PW{1'b0}};
      job_out_pitch <= {PW{1'b0}};
      job_len <= {LW{1'b0}};
      job_tout <= {LW{1'b0}};
      job_c <= 4'd0;
      job_s <= 4'd0;
      job_k <= {KW{1'b0}};
      job_shift <= {RSY_DD_SHIFT_W{1'b0}};
      job_narrow <= 1'b0;
      job_table <= 1'b0;
      job_tag <= {RSY_DD_JTAG_W{1'b0}};
      job_desc_addr <= {AW{1'b0}};
    end else begin
      job_start <= start_go;

      if (start_go) begin
        job_active <= 1'b1;
      end else if (out_done) begin
        job_active <= 1'b0;
      end

      if (start_go) begin
        job_invalid <= !held_valid_q;
        job_in_base <= desc_in_base;
        job_out_base <= desc_out_base;
        job_table_base <= desc_table_base;
        job_in_pitch <= desc_in_pitch;
        job_out_pitch <= desc_out_pitch;
        job_len <= desc_len;
        job_tout <= desc_tout;
        job_c <= desc_c;
        job_s <= desc_s;
        job_k <= desc_k;
        job_shift <= desc_shift[RSY_DD_SHIFT_W-1:0];
        job_narrow <= desc_narrow;
        job_table <= desc_table;
        job_tag <= desc_tag;
        job_desc_addr <= job_desc_addr_req;
      end
    end
  end

  // status by priority
  assign ev_read = fetch_table_error || rtn_row_error;
  assign live_read = read_flag_q || (ev_read && !record_q);
  assign live_range = range_flag_q || (fetch_range && !record_q);
  assign live_write = write_flag_q || (out_write_error && !record_q);
  assign job_status = abort_flag_q ? RSY_DD_ST_ABORTED
      : job_invalid ? RSY_DD_ST_INVALID
      : live_read ? RSY_DD_ST_READ_ERROR
      : live_range ? RSY_DD_ST_RANGE
      : live_write ? RSY_DD_ST_WRITE_ERROR
      : RSY_DD_ST_OK;

  // the abort reaches the status two cycles after regs_abort, so a record
  // offered in that cycle or earlier keeps the status it had, and nothing
  // changes the status once the record is offered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_delay_q <= 1'b0;
      abort_flag_q <= 1'b0;
      read_flag_q <= 1'b0;
      range_flag_q <= 1'b0;
      write_flag_q <= 1'b0;
      record_q <= 1'b0;
      stop_q <= 1'b0;
    end else begin
      abort_delay_q <= regs_abort;
      if (start_go) begin
        abort_flag_q <= 1'b0;
        read_flag_q <= 1'b0;
        range_flag_q <= 1'b0;
        write_flag_q <= 1'b0;
        record_q <= 1'b0;
        stop_q <= 1'b0;
      end else if (job_active) begin
        if (!record_q) begin
          read_flag_q <= live_read;
          range_flag_q <= live_range;
          write_flag_q <= live_write;
          if (abort_delay_q && !out_record_offer) begin
            abort_flag_q <= 1'b1;
          end
          if (out_record_offer) begin
            record_q <= 1'b1;
          end
        end
        if (ev_read || fetch_range || out_write_error || abort_delay_q) begin
          stop_q <= 1'b1;
        end
      end
    end
  end

  // A table error reaches this unit a cycle later than a row error, because the
  // row fetch registers it, so it stops the job at once to give both one stop cycle.
  // It is left ungated: a table error only comes for the running job after its start.
  assign job_stop = stop_q || fetch_table_error;

  // completion
  assign done = out_done && job_active;
  assign done_error = done && ((out_done_resp == RSY_DD_RESP_SLVERR)
      || (out_done_resp == RSY_DD_RESP_DECERR));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_head <= {PTR_W{1'b0}};
      job_ev_done <= 1'b0;
      job_ev_error <= 1'b0;
      job_ev_read_error <= 1'b0;
      job_ev_write_error <= 1'b0;
      job_ev_halt <= 1'b0;
      job_halt_desc <= 1'b0;
      job_halt_completion <= 1'b0;
    end else begin
      if (regs_ring_write) begin
        job_head <= {PTR_W{1'b0}};
      end else if (done) begin
        job_head <= job_head + PTR_ONE;
      end

      job_ev_done <= done;
      job_ev_error <= done && (job_status != RSY_DD_ST_OK);
      job_ev_read_error <= done && (job_status == RSY_DD_ST_READ_ERROR);
      job_ev_write_error <= done && (job_status == RSY_DD_ST_WRITE_ERROR);
      job_ev_halt <= read_fail || done_error;

      if (regs_ring_write) begin
        job_halt_desc <= 1'b0;
        job_halt_completion <= 1'b0;
        end else begin
        if (read_fail) begin
          job_halt_desc <= 1'b1;
        end
        if (done_error) begin
          job_halt_completion <= 1'b1;
        end
      end
    end
  end

  // abort completion and busy
  assign abort_idle = !job_active && !job_desc_req && !desc_out_q && fetch_idle && out_writes_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_busy_q <= 1'b0;
      job_abort_done <= 1'b0;
      job_ev_abort_done <= 1'b0;
      job_busy <= 1'b0;
    end else begin
      job_ev_abort_done <= 1'b0;
      // an ENABLE write clears ABORT_DONE only once it is set, so one written during
      // the abort, or in the cycle it completes, leaves it set
      if (regs_abort) begin
        abort_busy_q <= 1'b1;
        job_abort_done <= 1'b0;
      end else if (abort_busy_q && abort_idle) begin
        abort_busy_q <= 1'b0;
        job_abort_done <= 1'b1;
        job_ev_abort_done <= 1'b1;
      end else if (regs_enable_set) begin
        job_abort_done <= 1'b0;
      end

      job_busy <= job_active || prep_q || job_desc_req || desc_out_q || check_busy || !fetch_idle
          || !out_writes_idle;
    end
  end

endmodule

module rsy_sched_fetch (
  clk,
  rst_n,
  q_enable,
  q_abort,
  q_abort_pending,
  q_ring_reset,
  q_halt,
  q_desc_base,
  q_desc_size,
  q_desc_tail,
  q_commit,
  sched_ar_valid,
  sched_ar_id,
  sched_ar_addr,
  sched_ar_len,
  pref_sched_ar_ready,
  rtn_desc_valid,
  rtn_desc_queue,
  rtn_desc_data,
  rtn_desc_last,
  rtn_desc_error,
  q_held,
  q_outstanding,
  q_ring_empty,
  q_desc_halt,
  q_desc_error,
  q_fetch_ptr,
  q_struct_ok,
  q_addr,
  q_nbins,
  q_nbins_write,
  first_nbins,
  q_window,
  q_beam,
  q_dm,
  q_tag,
  q_thresh,
  q_desc_addr
);
  `include "rsy_params.vh"

  localparam QN = RSY_QUEUES;
  localparam QW = RSY_QW;
  localparam LV = RSY_LEVELS;
  localparam AW = RSY_AXI_AW;
  localparam PW = RSY_DPTR_W;
  localparam NW = RSY_NBINS_W;
  localparam WORDS_PER_BEAT = RSY_AXI_DW / 32;
  localparam [7:0] DESC_LEN = RSY_DESC_BEATS - 1;
  localparam [23:0] NBINS_MAX = 24'd1 << RSY_BIN_W;
  localparam [3:0] WINDOW_MAX = RSY_WIN_MAX;

  input wire clk;
  input wire rst_n;

  input wire [QN-1:0] q_enable;
  input wire [QN-1:0] q_abort;
  input wire [QN-1:0] q_abort_pending;
  input wire [QN-1:0] q_ring_reset;
  input wire [QN-1:0] q_halt;
  input wire [QN*AW-1:0] q_desc_base;
  input wire [QN*RSY_DSIZE_W-1:0] q_desc_size;
  input wire [QN*PW-1:0] q_desc_tail;
  input wire [QN-1:0] q_commit;

  output wire sched_ar_valid;
  output wire [RSY_AXI_IDW-1:0] sched_ar_id;
  output wire [AW-1:0] sched_ar_addr;
  output wire [7:0] sched_ar_len;
  input wire pref_sched_ar_ready;

  input wire rtn_desc_valid;
  input wire [QW-1:0] rtn_desc_queue;
  // only the descriptor words the engine uses are read from a beat
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RSY_AXI_DW-1:0] rtn_desc_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rtn_desc_last;
  input wire rtn_desc_error;

  output wire [QN-1:0] q_held;
  output wire [QN-1:0] q_outstanding;
  output wire [QN-1:0] q_ring_empty;
  output wire [QN-1:0] q_desc_halt;
  output wire [QN-1:0] q_desc_error;
  output wire [QN*PW-1:0] q_fetch_ptr;
  output wire [QN-1:0] q_struct_ok;
  output wire [QN*AW-1:0] q_addr;
  output wire [QN*NW-1:0] q_nbins;
  output wire [QN-1:0] q_nbins_write;
  output wire [NW-1:0] first_nbins;
  output wire [QN*RSY_WIN_W-1:0] q_window;
  output wire [QN*RSY_BEAM_W-1:0] q_beam;
  output wire [QN*RSY_DM_W-1:0] q_dm;
  output wire [QN*RSY_JTAG_W-1:0] q_tag;
  output wire [QN*LV*RSY_THR_W-1:0] q_thresh;
  output wire [QN*AW-1:0] q_desc_addr;

  // beat fields and validation
  wire [31:0] beat_addr_lo;
  wire [7:0] beat_addr_hi;
  wire [23:0] beat_nbins;
  wire [3:0] beat_window;
  wire [31:0] beat_beam_dm;
  wire [31:0] beat_tag;
  wire beat_addr_ok;
  wire beat_nbins_ok;
  wire beat_window_ok;
  wire beat_ok;

  assign beat_addr_lo = rtn_desc_data[RSY_DW_ADDR_LO*32+:32];
  assign beat_addr_hi = rtn_desc_data[RSY_DW_ADDR_HI*32+:8];
  assign beat_nbins = rtn_desc_data[RSY_DW_NBINS*32+:24];
  assign first_nbins = beat_nbins[NW-1:0];
  assign beat_window = rtn_desc_data[RSY_DW_WINDOW*32+:4];
  assign beat_beam_dm = rtn_desc_data[RSY_DW_BEAM_DM*32+:32];
  assign beat_tag = rtn_desc_data[RSY_DW_TAG*32+:32];

  assign beat_addr_ok = (beat_addr_lo[7:0] == 8'd0);
  assign beat_nbins_ok = (beat_nbins[RSY_LOG2_BEAT_BINS-1:0] == {RSY_LOG2_BEAT_BINS{1'b0}}) &&
                         (beat_nbins != 24'd0) && (beat_nbins <= NBINS_MAX);
  assign beat_window_ok = (beat_window != 4'd0) && (beat_window <= WINDOW_MAX);
  assign beat_ok = beat_addr_ok && beat_nbins_ok && beat_window_ok;

  // read request arbitration
  wire [QN-1:0] fetch_request;
  reg [QW-1:0] rr_ptr_q;
  reg pick_valid;
  reg [QW-1:0] pick_queue;
  reg [QW-1:0] pick_index;
  integer offset;

  always @(*) begin
    pick_valid = 1'b0;
    pick_queue = {QW{1'b0}};
    for (offset = QN - 1; offset >= 0; offset = offset - 1) begin
      pick_index = rr_ptr_q + offset[QW-1:0];
      if (fetch_request[pick_index]) begin
        pick_valid = 1'b1;
        pick_queue = pick_index;
      end
    end
  end

  // request pipeline: select, address, issue
  reg select_valid_q;
  reg [QW-1:0] select_queue_q;
  reg issue_valid_q;
  reg [QW-1:0] issue_queue_q;
  reg [AW-1:0] issue_base_q;
  reg [PW-1:0] issue_offset_q;
  reg ar_valid_q;
  reg [QW-1:0] ar_queue_q;
  reg [AW-1:0] ar_addr_q;

  wire ar_free;
  wire issue_move;
  wire issue_free;
  wire select_move;
  wire select_free;
  wire pick_take;
  wire [AW-1:0] select_base;
  wire [RSY_DSIZE_W-1:0] select_size;
  wire [PW-1:0] select_ptr;
  wire [PW-1:0] select_mask;
  wire [AW-1:0] issue_addr;

  assign ar_free = !ar_valid_q || pref_sched_ar_ready;
  assign issue_move = issue_valid_q && ar_free;
  assign issue_free = !issue_valid_q || issue_move;
  assign select_move = select_valid_q && issue_free;
  assign select_free = !select_valid_q || select_move;
  assign pick_take = pick_valid && select_free;

  assign select_base = q_desc_base[select_queue_q*AW+:AW];
  assign select_size = q_desc_size[select_queue_q*RSY_DSIZE_W+:RSY_DSIZE_W];
  assign select_ptr = q_fetch_ptr[select_queue_q*PW+:PW];
  assign select_mask = ~({PW{1'b1}} << select_size);
  assign issue_addr = issue_base_q + {{(AW - PW - 6) {1'b0}}, issue_offset_q, 6'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_ptr_q <= {QW{1'b0}};
      select_valid_q <= 1'b0;
      select_queue_q <= {QW{1'b0}};
      issue_valid_q <= 1'b0;
      issue_queue_q <= {QW{1'b0}};
      issue_base_q <= {AW{1'b0}};
      issue_offset_q <= {PW{1'b0}};
      ar_valid_q <= 1'b0;
      ar_queue_q <= {QW{1'b0}};
      ar_addr_q <= {AW{1'b0}};
    end else begin
      if (pick_take) begin
        rr_ptr_q <= pick_queue + 1'b1;
      end

      if (select_free) begin
        select_valid_q <= pick_valid;
        if (pick_valid) begin
          select_queue_q <= pick_queue;
        end
      end

      if (issue_free) begin
        issue_valid_q <= select_valid_q;
        if (select_valid_q) begin
          issue_queue_q  <= select_queue_q;
          issue_base_q   <= select_base;
          issue_offset_q <= select_ptr & select_mask;
        end
      end

      if (issue_move) begin
        ar_valid_q <= 1'b1;
        ar_queue_q <= issue_queue_q;
        ar_addr_q  <= issue_addr;
      end else if (pref_sched_ar_ready) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign sched_ar_valid = ar_valid_q;
  assign sched_ar_id = RSY_DESC_ID_BASE | {{(RSY_AXI_IDW - QW) {1'b0}}, ar_queue_q};
  assign sched_ar_addr = ar_addr_q;
  assign sched_ar_len = DESC_LEN;

  // per-queue ring state and held descriptor
  genvar queue;
  genvar level;
  generate
    for (queue = 0; queue < QN; queue = queue + 1) begin : g_queue
      reg [PW-1:0] ptr_q;
      reg held_q;
      reg outstanding_q;
      reg stale_q;
      reg beat_q;
      reg error_q;
      reg halt_q;
      reg error_pulse_q;
      reg struct_ok_q;
      reg [AW-1:0] addr_q;
      reg [NW-1:0] nbins_q;
      reg [RSY_WIN_W-1:0] window_q;
      reg [RSY_BEAM_W-1:0] beam_q;
      reg [RSY_DM_W-1:0] dm_q;
      reg [RSY_JTAG_W-1:0] tag_q;
      reg [AW-1:0] desc_addr_q;

      wire hit;
      wire hit_first;
      wire hit_last;
      wire drop;
      wire failed;

      assign hit = rtn_desc_valid && (rtn_desc_queue == queue);
      assign hit_first = hit && !beat_q;
      assign hit_last = hit && rtn_desc_last;
      assign drop = stale_q || q_abort[queue] || q_ring_reset[queue];
      assign failed = error_q || rtn_desc_error;

      assign fetch_request[queue] = q_enable[queue] && !held_q && !outstanding_q &&
                                    !halt_q && !q_halt[queue] && !q_abort_pending[queue] &&
                                    !q_abort[queue] && !q_ring_reset[queue] &&
                                    (q_desc_tail[queue*PW+:PW] != ptr_q);

      // pointer, flags and beat count
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ptr_q <= {PW{1'b0}};
          held_q <= 1'b0;
          outstanding_q <= 1'b0;
          stale_q <= 1'b0;
          beat_q <= 1'b0;
          error_q <= 1'b0;
          halt_q <= 1'b0;
          error_pulse_q <= 1'b0;
        end else begin
          error_pulse_q <= 1'b0;

          if (pick_take && (pick_queue == queue)) begin
            outstanding_q <= 1'b1;
          end

          if (hit) begin
            beat_q  <= !rtn_desc_last;
            error_q <= !rtn_desc_last && failed;
          end

          if (hit_last) begin
            outstanding_q <= 1'b0;
            stale_q <= 1'b0;
            if (!drop && failed) begin
              halt_q <= 1'b1;
              error_pulse_q <= 1'b1;
            end else if (!drop) begin
              held_q <= 1'b1;
            end
          end else if ((q_abort[queue] || q_ring_reset[queue]) && outstanding_q) begin
            stale_q <= 1'b1;
          end

          if (q_commit[queue]) begin
            held_q <= 1'b0;
            ptr_q  <= ptr_q + 1'b1;
          end

          if (q_abort[queue]) begin
            held_q <= 1'b0;
          end

          if (q_ring_reset[queue]) begin
            ptr_q  <= {PW{1'b0}};
            held_q <= 1'b0;
            halt_q <= 1'b0;
          end
        end
      end

      // descriptor fields of the first beat
      always @(posedge clk) begin
        if (hit_first) begin
          struct_ok_q <= beat_ok;
          addr_q <= {beat_addr_hi, beat_addr_lo};
          nbins_q <= beat_nbins[NW-1:0];
          window_q <= beat_window;
          beam_q <= beat_beam_dm[15:0];
          dm_q <= beat_beam_dm[31:16];
          tag_q <= beat_tag;
        end
      end

      always @(posedge clk) begin
        if (issue_move && (issue_queue_q == queue)) begin
          desc_addr_q <= issue_addr;
        end
      end

      // thresholds may arrive in a later beat
      for (level = 0; level < LV; level = level + 1) begin : g_level
        localparam WORD = RSY_DW_THRESH + level;
        localparam BEAT = WORD / WORDS_PER_BEAT;
        localparam LANE = WORD % WORDS_PER_BEAT;

        reg [RSY_THR_W-1:0] thresh_q;

        always @(posedge clk) begin
          if (hit && (beat_q == BEAT[0])) begin
            thresh_q <= rtn_desc_data[LANE*32+:RSY_THR_W];
          end
        end

        assign q_thresh[(queue*LV+level)*RSY_THR_W+:RSY_THR_W] = thresh_q;
      end

      assign q_held[queue] = held_q;
      assign q_outstanding[queue] = outstanding_q;
      assign q_ring_empty[queue] = (q_desc_tail[queue*PW+:PW] == ptr_q);
      assign q_desc_halt[queue] = halt_q;
      assign q_desc_error[queue] = error_pulse_q;
      assign q_fetch_ptr[queue*PW+:PW] = ptr_q;
      assign q_struct_ok[queue] = struct_ok_q;
      assign q_addr[queue*AW+:AW] = addr_q;
      assign q_nbins[queue*NW+:NW] = nbins_q;
      assign q_nbins_write[queue] = hit_first;
      assign q_window[queue*RSY_WIN_W+:RSY_WIN_W] = window_q;
      assign q_beam[queue*RSY_BEAM_W+:RSY_BEAM_W] = beam_q;
      assign q_dm[queue*RSY_DM_W+:RSY_DM_W] = dm_q;
      assign q_tag[queue*RSY_JTAG_W+:RSY_JTAG_W] = tag_q;
      assign q_desc_addr[queue*AW+:AW] = desc_addr_q;
    end
  endgenerate

endmodule

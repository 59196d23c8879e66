module rsy_dd_cover (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n,
    input logic axi_arvalid,
    input logic axi_arready,
    input logic [6:0] axi_arid,
    input logic [39:0] axi_araddr,
    input logic [7:0] axi_arlen,
    input logic axi_rvalid,
    input logic axi_rready,
    input logic [6:0] axi_rid,
    input logic [rsy_dd_ref_pkg::RSY_DD_AXI_DW-1:0] axi_rdata,
    input logic [1:0] axi_rresp,
    input logic axi_rlast,
    input logic axi_awvalid,
    input logic axi_awready,
    input logic axi_wvalid,
    input logic axi_wready,
    input logic axi_bvalid,
    input logic axi_bready,
    input logic [1:0] axi_bresp,
    input logic regs_abort,
    input logic job_halt_desc,
    input logic job_halt_completion,
    input logic job_ev_abort_done,
    input logic job_start,
    input logic job_active,
    input logic job_invalid,
    input logic job_stop,
    input logic [2:0] job_status,
    input logic [39:0] job_table_base,
    input logic [31:0] job_in_pitch,
    input logic [31:0] job_out_pitch,
    input logic [24:0] job_len,
    input logic [24:0] job_tout,
    input logic [3:0] job_c,
    input logic [3:0] job_s,
    input logic [2:0] job_k,
    input logic [3:0] job_shift,
    input logic job_narrow,
    input logic job_table,
    input logic fetch_tag_valid,
    input logic [rsy_dd_ref_pkg::RSY_DD_TAG_W-1:0] fetch_tag_id,
    input logic [rsy_dd_ref_pkg::RSY_DD_ROW_W-1:0] fetch_tag_ring,
    input logic [rsy_dd_ref_pkg::RSY_DD_R-1:0] fetch_stream_valid,
    input logic [rsy_dd_ref_pkg::RSY_DD_R*rsy_dd_ref_pkg::RSY_DD_LANE_W-1:0] fetch_stream_lane,
    input logic [rsy_dd_ref_pkg::RSY_DD_R-1:0] tree_slot_free,
    input logic [rsy_dd_ref_pkg::RSY_DD_R-1:0] tree_ring_read,
    input logic [rsy_dd_ref_pkg::RSY_DD_R-1:0] rtn_ring_grant,
    input logic tree_wait_ring,
    input logic tree_out_valid,
    input logic tree_out_keep,
    input logic out_tree_ready,
    input logic out_record_offer,
    input logic out_wbeat,
    input logic [rsy_dd_ref_pkg::RSY_DD_SAT_INC_W-1:0] out_sat_inc
);
  // the covergroups below stop the coverage build with an internal error unless std is imported
  import std::*;
  import rsy_tb_pkg::fail;
  import rsy_dd_ref_pkg::*;

  localparam int ROWS = RSY_DD_R;
  localparam int LOG2R = RSY_DD_LOG2R;
  localparam int C_MAX = RSY_DD_C_LOG2_MAX;
  localparam int S = RSY_DD_BEAT_S16;
  localparam int LANE_W = RSY_DD_LANE_W;
  localparam int TAGS = RSY_DD_RD_TAGS;
  localparam int SLOTS = RSY_DD_RING_SLOTS;
  localparam int BEAT_BYTES = RSY_DD_BEAT_BYTES;
  localparam int BURST_BEATS = RSY_DD_BURST_BEATS;

  // beats of one run to a ring that count as a run
  localparam int RUN_BEATS = BURST_BEATS;

  // job fields are written at job_start and read one cycle later
  logic start_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) start_q <= 0;
    else start_q <= job_start;
  end

  wire valid_start = start_q && !job_invalid;

  // read and write transfers
  wire ar_beat = axi_arvalid && axi_arready;
  wire r_beat = axi_rvalid && axi_rready;
  wire aw_beat = axi_awvalid && axi_awready;
  wire w_beat = axi_wvalid && axi_wready;
  wire b_beat = axi_bvalid && axi_bready;
  wire ar_row = ar_beat && axi_arid < TAGS;
  wire ar_desc = ar_beat && axi_arid == RSY_DD_DESC_ID;
  wire ar_table = ar_beat && axi_arid == RSY_DD_TABLE_ID;
  wire r_row = r_beat && axi_rid < TAGS;
  wire r_desc = r_beat && axi_rid == RSY_DD_DESC_ID;
  wire r_table = r_beat && axi_rid == RSY_DD_TABLE_ID;

  // open reads and writes, and the kind of every write burst
  int row_reads_q;
  int table_reads_q;
  int desc_reads_q;
  int output_writes_q;
  logic record_offered_q;
  logic record_aw_wait_q;
  logic b_kinds[$];
  logic b_error_q;
  logic b_error_record_q;
  logic [1:0] b_resp_q;

  wire record_aw = aw_beat && (out_record_offer || record_aw_wait_q);

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      row_reads_q <= 0;
      table_reads_q <= 0;
      desc_reads_q <= 0;
      output_writes_q <= 0;
      record_offered_q <= 0;
      record_aw_wait_q <= 0;
      b_kinds.delete();
      b_error_q <= 0;
      b_error_record_q <= 0;
      b_resp_q <= '0;
    end else begin
      row_reads_q <= row_reads_q + int'(ar_row) - int'(r_row && axi_rlast);
      table_reads_q <= table_reads_q + int'(ar_table) - int'(r_table && axi_rlast);
      desc_reads_q <= desc_reads_q + int'(ar_desc) - int'(r_desc && axi_rlast);
      output_writes_q <= output_writes_q + int'(aw_beat && !record_aw)
          - int'(b_beat && b_kinds.size() > 0 && !b_kinds[0]);

      if (job_start) record_offered_q <= 0;
      else if (out_record_offer) record_offered_q <= 1;
      if (record_aw) record_aw_wait_q <= 0;
      else if (out_record_offer) record_aw_wait_q <= 1;

      b_error_q <= b_beat && axi_bresp[1] && b_kinds.size() > 0;
      b_error_record_q <= b_kinds.size() > 0 && b_kinds[0];
      b_resp_q <= axi_bresp;
      if (aw_beat) b_kinds.push_back(record_aw);
      if (b_beat && b_kinds.size() > 0) void'(b_kinds.pop_front());
    end
  end

  // the shadow counts carry assertions, so that a count out of its range fails the test
  // instead of giving a false hit
  a_open_counts :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    row_reads_q >= 0 && table_reads_q >= 0 && desc_reads_q >= 0 && desc_reads_q <= 1 &&
    output_writes_q >= 0)
  else fail($sformatf("open reads %0d row, %0d table, %0d descriptor, %0d output writes",
                      row_reads_q, table_reads_q, desc_reads_q, output_writes_q));

  a_b_kind :
  assert property (@(posedge clk) disable iff (!rst_sync_n) b_beat |-> b_kinds.size() > 0)
  else fail("a B response with no write burst open");

  // held descriptor: returned whole and not yet started, discarded by an abort
  logic abort_busy_q;
  logic desc_error_q;
  logic held_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      abort_busy_q <= 0;
      desc_error_q <= 0;
      held_q <= 0;
    end else begin
      if (regs_abort) abort_busy_q <= 1;
      else if (job_ev_abort_done) abort_busy_q <= 0;

      if (r_desc) desc_error_q <= (axi_rlast ? 1'b0 : desc_error_q | axi_rresp[1]);

      if (job_start || regs_abort) held_q <= 0;
      else if (r_desc && axi_rlast && !abort_busy_q && !desc_error_q && !axi_rresp[1]) held_q <= 1;
    end
  end

  // offset table entries as read, by entry address
  logic [39:0] table_ar_address[$];
  int unsigned table_beat_q;
  logic [15:0] table_entries[longint unsigned];
  logic table_first_q;
  logic table_last_q;

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      table_ar_address.delete();
      table_beat_q <= 0;
      table_first_q <= 0;
      table_last_q <= 0;
    end else begin
      // a table job that completes OK, with a window at sample 0 or one ending on the row's
      // last sample
      table_first_q <= 0;
      table_last_q <= 0;
      if (out_record_offer && job_table && job_status == RSY_DD_ST_OK)
        for (longint unsigned row = 0; row < (64'd1 << job_c); row++) begin
          longint unsigned entry;
          entry = longint'(job_table_base) / 2 + row;
          if (table_entries.exists(entry)) begin
            if (table_entries[entry] == 0) table_first_q <= 1;
            if (longint'(table_entries[entry]) + job_tout + (64'd1 << job_k) - 1 == job_len)
              table_last_q <= 1;
          end
        end

      if (ar_table) table_ar_address.push_back(axi_araddr);
      if (r_table && table_ar_address.size() > 0) begin
        longint unsigned entry;
        entry = (longint'(table_ar_address[0]) + table_beat_q * BEAT_BYTES) / 2;
        if (!axi_rresp[1])
          for (int word = 0; word < BEAT_BYTES / 2; word++)
          table_entries[entry+word] = axi_rdata[16*word+:16];
        if (axi_rlast) begin
          void'(table_ar_address.pop_front());
          table_beat_q <= 0;
        end else begin
          table_beat_q <= table_beat_q + 1;
        end
      end
    end
  end

  // kept output pairs of the job, to find the super-group seams
  int unsigned pairs_q;
  wire pair_kept = tree_out_valid && out_tree_ready && tree_out_keep;
  wire seam_smallest = pair_kept && job_tout == S && pairs_q != 0 && pairs_q % (S / 2) == 0;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) pairs_q <= 0;
    else if (job_start) pairs_q <= 0;
    else if (pair_kept) pairs_q <= pairs_q + 1;
  end

  // ring slots in use, and the ring of every row tag
  int slots_q[ROWS];
  logic [ROWS-1:0] full_seen_q;
  logic [ROWS-1:0] stream_first_q;
  logic [RSY_DD_ROW_W-1:0] tag_ring_q[TAGS];
  logic full_wait;
  logic cross_4k;

  always_comb begin
    full_wait = 0;
    cross_4k = 0;
    if (fetch_tag_valid) begin
      full_wait = full_seen_q[fetch_tag_ring];
      cross_4k = !stream_first_q[fetch_tag_ring] && !fetch_stream_valid[fetch_tag_ring] &&
          axi_araddr[11:0] == 0;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      for (int ring = 0; ring < ROWS; ring++) slots_q[ring] <= 0;
      full_seen_q <= '0;
      stream_first_q <= '0;
    end else if (job_start) begin
      for (int ring = 0; ring < ROWS; ring++) slots_q[ring] <= 0;
      full_seen_q <= '0;
      stream_first_q <= '0;
    end else begin
      for (int ring = 0; ring < ROWS; ring++) begin
        int taken;
        taken = int'(fetch_tag_valid && fetch_tag_ring == ring);
        slots_q[ring] <= slots_q[ring] + taken - int'(tree_slot_free[ring]);
        if (taken != 0) full_seen_q[ring] <= 0;
        else if (slots_q[ring] == SLOTS) full_seen_q[ring] <= 1;
        if (taken != 0) stream_first_q[ring] <= 0;
        if (fetch_stream_valid[ring] && !(taken != 0)) stream_first_q[ring] <= 1;
      end
      if (fetch_tag_valid) tag_ring_q[fetch_tag_id] <= fetch_tag_ring;
    end
  end

  logic slots_in_range;

  always_comb begin
    slots_in_range = 1;
    for (int ring = 0; ring < ROWS; ring++) begin
      if (slots_q[ring] < 0 || slots_q[ring] > SLOTS) slots_in_range = 0;
    end
  end

  a_ring_slots :
  assert property (@(posedge clk) disable iff (!rst_sync_n) slots_in_range)
  else fail($sformatf("ring slots in use outside 0 to %0d", SLOTS));

  // runs of R beats to one ring, and reads of that ring refused during the run
  logic [RSY_DD_ROW_W-1:0] run_ring_q;
  int unsigned run_beats_q;
  logic run_refused_q;
  wire [RSY_DD_ROW_W-1:0] beat_ring = tag_ring_q[axi_rid[RSY_DD_TAG_W-1:0]];
  wire run_goes_on = r_row && run_beats_q != 0 && beat_ring == run_ring_q;
  wire run_refused = run_beats_q >= RUN_BEATS && tree_ring_read[run_ring_q] &&
      !rtn_ring_grant[run_ring_q];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      run_ring_q <= '0;
      run_beats_q <= 0;
      run_refused_q <= 0;
    end else begin
      run_refused_q <= run_refused;
      if (run_goes_on) run_beats_q <= run_beats_q + 1;
      else if (r_row) begin
        run_ring_q  <= beat_ring;
        run_beats_q <= 1;
      end else run_beats_q <= 0;
    end
  end

  // phase of the job an abort meets
  wire abort_fetch = regs_abort && desc_reads_q > 0 && !job_active;
  wire abort_held = regs_abort && held_q;
  wire abort_running = regs_abort && job_active && !job_stop && !record_offered_q;
  wire abort_reading = abort_running && row_reads_q > 0 && output_writes_q == 0;
  wire abort_writing = abort_running && row_reads_q > 0 && output_writes_q > 0;
  wire abort_draining = abort_running && row_reads_q == 0 && table_reads_q == 0 &&
      output_writes_q > 0;
  wire abort_table = abort_running && table_reads_q > 0;
  wire abort_record = regs_abort && job_active && record_offered_q;
  wire abort_quiet = regs_abort && !job_active && desc_reads_q == 0 && !held_q;

  // reset with transfers open
  logic rst_n_q;
  logic traffic_q;

  always @(posedge clk) begin
    rst_n_q <= rst_n;
    traffic_q <= rst_sync_n &&
        (row_reads_q > 0 || table_reads_q > 0 || desc_reads_q > 0 || b_kinds.size() > 0);
  end

  // halts
  logic halt_desc_q;
  logic halt_completion_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      halt_desc_q <= 0;
      halt_completion_q <= 0;
    end else begin
      halt_desc_q <= job_halt_desc;
      halt_completion_q <= job_halt_completion;
    end
  end

  // cover points
  covergroup cg_pass @(posedge clk iff (rst_sync_n && valid_start));
    cp_s_k1: coverpoint job_s iff (job_k == 1) {bins s[] = {[0 : C_MAX - 1]};}
    cp_s_k2: coverpoint job_s iff (job_k == 2) {bins s[] = {[0 : C_MAX - 2]};}
    cp_s_k3: coverpoint job_s iff (job_k == 3) {bins s[] = {[0 : C_MAX - 3]};}
    cp_s_k4: coverpoint job_s iff (job_k == 4) {bins s[] = {[0 : C_MAX - 4]};}
    cp_width: coverpoint job_narrow {bins wide = {0}; bins narrow = {1};}
    cp_shift: coverpoint job_shift {bins shift[] = {[0 : 15]};}
  endgroup

  covergroup cg_row_start with function sample (logic narrow, int unsigned lane);
    cp_wide: coverpoint lane iff (!narrow) {bins lane[] = {[0 : S - 1]};}
    cp_narrow: coverpoint lane iff (narrow) {bins lane[] = {[0 : 2 * S - 1]};}
  endgroup

  covergroup cg_status @(posedge clk iff (rst_sync_n && out_record_offer));
    cp_status: coverpoint job_status {
      bins ok = {RSY_DD_ST_OK};
      bins invalid = {RSY_DD_ST_INVALID};
      bins range = {RSY_DD_ST_RANGE};
      bins read_error = {RSY_DD_ST_READ_ERROR};
      bins write_error = {RSY_DD_ST_WRITE_ERROR};
      bins aborted = {RSY_DD_ST_ABORTED};
    }
  endgroup

  covergroup cg_read_error @(posedge clk iff (rst_sync_n && r_beat && axi_rresp[1]));
    cp_resp: coverpoint axi_rresp {bins slverr = {RSY_DD_RESP_SLVERR}; bins decerr = {RSY_DD_RESP_DECERR};}
    cp_stream: coverpoint axi_rid {
      bins row = {[0 : TAGS - 1]};
      bins descriptor = {RSY_DD_DESC_ID};
      bins table_read = {RSY_DD_TABLE_ID};
    }
    x_resp_stream: cross cp_resp, cp_stream;
  endgroup

  covergroup cg_write_error @(posedge clk iff (rst_sync_n && b_error_q));
    cp_resp: coverpoint b_resp_q {bins slverr = {RSY_DD_RESP_SLVERR}; bins decerr = {RSY_DD_RESP_DECERR};}
    cp_burst: coverpoint b_error_record_q {bins output_burst = {0}; bins record = {1};}
    x_resp_burst: cross cp_resp, cp_burst;
  endgroup

  cg_pass cg_pass_inst = new();
  cg_row_start cg_row_start_inst = new();
  cg_status cg_status_inst = new();
  cg_read_error cg_read_error_inst = new();
  cg_write_error cg_write_error_inst = new();

  always @(posedge clk) begin
    if (rst_sync_n)
      for (int ring = 0; ring < ROWS; ring++) begin
        if (fetch_stream_valid[ring])
          cg_row_start_inst.sample(job_narrow, fetch_stream_lane[ring*LANE_W+:LANE_W]);
      end
  end

  // data path
  c_saturated_beat :
  cover property (@(posedge clk) disable iff (!rst_sync_n) out_wbeat && out_sat_inc != 0);

  c_in_pitch_64 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) valid_start && job_in_pitch % 512 != 0);

  c_out_pitch_64 :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    valid_start && job_out_pitch % 512 != 0);

  c_table_window_first :
  cover property (@(posedge clk) disable iff (!rst_sync_n) table_first_q);

  c_table_window_last :
  cover property (@(posedge clk) disable iff (!rst_sync_n) table_last_q);

  c_seam_smallest_tout :
  cover property (@(posedge clk) disable iff (!rst_sync_n) seam_smallest);

  // reads and rings
  c_window_4k :
  cover property (@(posedge clk) disable iff (!rst_sync_n) cross_4k);

  c_ring_full_wait :
  cover property (@(posedge clk) disable iff (!rst_sync_n) full_wait && !job_start);

  c_ring_run_stall :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    (run_refused || run_refused_q) && tree_wait_ring);

  c_obuf_full_w_held :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    tree_out_valid && !out_tree_ready && axi_wvalid && !axi_wready);

  // halts, aborts and reset
  c_halt_desc :
  cover property (@(posedge clk) disable iff (!rst_sync_n) job_halt_desc && !halt_desc_q);

  c_halt_completion :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    job_halt_completion && !halt_completion_q);

  c_abort_quiet :
  cover property (@(posedge clk) disable iff (!rst_sync_n) abort_quiet);

  c_abort_fetch :
  cover property (@(posedge clk) disable iff (!rst_sync_n) abort_fetch);

  c_abort_held :
  cover property (@(posedge clk) disable iff (!rst_sync_n) abort_held);

  c_abort_reading :
  cover property (@(posedge clk) disable iff (!rst_sync_n) abort_reading);

  c_abort_writing :
  cover property (@(posedge clk) disable iff (!rst_sync_n) abort_writing);

  c_abort_draining :
  cover property (@(posedge clk) disable iff (!rst_sync_n) abort_draining);

  c_abort_table :
  cover property (@(posedge clk) disable iff (!rst_sync_n) abort_table);

  c_abort_record :
  cover property (@(posedge clk) disable iff (!rst_sync_n) abort_record);

  c_reset_in_traffic :
  cover property (@(posedge clk) !rst_n && rst_n_q && traffic_q);
endmodule

bind rsy_dd_top rsy_dd_cover u_cover (.*);

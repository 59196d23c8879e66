module rsy_cover (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n,
    input logic axi_arvalid,
    input logic axi_arready,
    input logic [6:0] axi_arid,
    input logic axi_rvalid,
    input logic axi_rready,
    input logic [6:0] axi_rid,
    input logic [1:0] axi_rresp,
    input logic axi_rlast,
    input logic axi_awvalid,
    input logic axi_awready,
    input logic [6:0] axi_awid,
    input logic [39:0] axi_awaddr,
    input logic [7:0] axi_awlen,
    input logic axi_wvalid,
    input logic axi_wready,
    input logic [rsy_tb_pkg::RSY_AXI_DW-1:0] axi_wdata,
    input logic [rsy_tb_pkg::RSY_AXI_DW/8-1:0] axi_wstrb,
    input logic axi_wlast,
    input logic axi_bvalid,
    input logic axi_bready,
    input logic [6:0] axi_bid,
    input logic [1:0] axi_bresp,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic sched_disp_valid,
    input logic sched_disp_slot,
    input logic [rsy_tb_pkg::RSY_QW-1:0] sched_disp_queue,
    input logic [1:0] sched_slot_valid,
    input logic [2*rsy_tb_pkg::RSY_NBINS_W-1:0] sched_slot_nbins,
    input logic [2*rsy_tb_pkg::RSY_WIN_W-1:0] sched_slot_window,
    input logic [2*rsy_tb_pkg::RSY_QUOTA_W-1:0] sched_slot_quota,
    input logic [1:0] sched_slot_abort,
    input logic [1:0] sched_slot_kill,
    input logic pref_tag_valid,
    input logic pref_tag_job,
    input logic rtn_tag_free_valid,
    input logic rtn_land_valid,
    input logic rtn_land_job,
    input logic lkp_term_valid,
    input logic lkp_term_slot,
    input logic lkp_term_last,
    input logic [rsy_tb_pkg::RSY_LEVELS-1:0] peak_valid,
    input logic [rsy_tb_pkg::RSY_LEVELS-1:0] peak_slot,
    input logic [rsy_tb_pkg::RSY_LEVELS*rsy_tb_pkg::RSY_BIN_W-1:0] peak_bin,
    input logic [rsy_tb_pkg::RSY_LEVELS-1:0] peak_last,
    input logic [rsy_tb_pkg::RSY_LEVELS-1:0] peak_nodata,
    input logic [rsy_tb_pkg::RSY_LEVELS-1:0] peak_hit,
    input logic [rsy_tb_pkg::RSY_LEVELS*rsy_tb_pkg::RSY_SUM_W-1:0] peak_sum,
    input logic [1:0] cand_credit_return,
    input logic lkp_charge_valid,
    input logic [rsy_tb_pkg::RSY_CHARGE_W-1:0] lkp_charge_cycles,
    input logic lkp_count_stall_lane,
    input logic lkp_count_stall_credit
);
  // the covergroups below stop the coverage build with an internal error unless std is imported
  import std::*;
  import rsy_tb_pkg::*;

  localparam int QN = RSY_QUEUES;
  localparam int LV = RSY_LEVELS;
  localparam int NW = RSY_NBINS_W;
  localparam int BW = RSY_BIN_W;
  localparam int SW = RSY_SUM_W;
  localparam int DW = RSY_AXI_DW;
  localparam int WW = RSY_WIN_W;
  localparam int QTW = RSY_QUOTA_W;
  localparam int CREDITS = RSY_CFIFO_DEPTH;
  localparam int TAGS = RSY_TAGS;

  // a cand unit holding this many items counts as a nearly full candidate FIFO
  localparam int NEAR_FULL = CREDITS - 8;

  // job slots
  logic [ NW-1:0] slot_nbins [2];
  logic [ WW-1:0] slot_window[2];
  logic [QTW-1:0] slot_quota [2];

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      slot_nbins[slot]  = sched_slot_nbins[slot*NW+:NW];
      slot_window[slot] = sched_slot_window[slot*WW+:WW];
      slot_quota[slot]  = sched_slot_quota[slot*QTW+:QTW];
    end
  end

  wire [NW-1:0] disp_nbins = slot_nbins[sched_disp_slot];
  wire [WW-1:0] disp_window = slot_window[sched_disp_slot];

  // items leaving the peak units
  wire peak_item = peak_valid[0] && !peak_nodata[0];
  wire item_slot = peak_slot[0];
  wire [BW-1:0] item_bin = peak_bin[BW-1:0];
  wire [NW-1:0] item_nbins = slot_nbins[item_slot];
  wire [WW-1:0] item_window = slot_window[item_slot];
  wire [7:0] item_levels = 8'(peak_hit);
  wire [3:0] item_hits = 4'($countones(peak_hit));

  logic hit_below_n;

  always_comb begin
    hit_below_n = 0;
    for (int level = 0; level < LV; level++) begin
      if (peak_hit[level] && item_bin < (BW'(2) << level)) hit_below_n = 1;
    end
  end

  // plateau: a candidate followed by an equal sum inside its window
  logic prev_valid_q;
  logic prev_slot_q;
  logic [BW-1:0] prev_bin_q;
  logic [LV-1:0] prev_hit_q;
  logic [LV*SW-1:0] prev_sum_q;
  logic plateau;

  always_comb begin
    plateau = 0;
    if (peak_item && prev_valid_q && prev_slot_q == item_slot && item_bin == prev_bin_q + 1'b1 &&
        item_window >= 3)
      for (int level = 0; level < LV; level++) begin
        if (prev_hit_q[level] && peak_sum[level*SW+:SW] == prev_sum_q[level*SW+:SW]) plateau = 1;
      end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      prev_valid_q <= 0;
      prev_slot_q  <= 0;
      prev_bin_q   <= '0;
      prev_hit_q   <= '0;
      prev_sum_q   <= '0;
    end else if (peak_valid[0]) begin
      prev_valid_q <= !peak_nodata[0];
      prev_slot_q  <= item_slot;
      prev_bin_q   <= item_bin;
      prev_hit_q   <= peak_hit;
      prev_sum_q   <= peak_sum;
    end
  end

  // window change between a job and the next one, already dispatched when the last bin leaves
  logic end_armed_q;
  logic end_slot_q;
  logic [WW-1:0] end_window_q;
  wire window_change_b2b = peak_item && end_armed_q && item_slot != end_slot_q &&
      item_window != end_window_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      end_armed_q  <= 0;
      end_slot_q   <= 0;
      end_window_q <= '0;
    end else if (peak_item) begin
      end_armed_q  <= peak_last[0] && sched_slot_valid[!item_slot];
      end_slot_q   <= item_slot;
      end_window_q <= item_window;
    end
  end

  // per-spectrum quota reached on the last bin
  int unsigned slot_hits_q[2];
  wire [31:0] hits_before = slot_hits_q[item_slot];
  wire quota_last_item = peak_item && item_bin == item_nbins - 1'b1 && !sched_slot_kill[item_slot] &&
      hits_before < slot_quota[item_slot] && hits_before + item_hits >= slot_quota[item_slot];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      slot_hits_q[0] <= 0;
      slot_hits_q[1] <= 0;
    end else begin
      if (peak_item) slot_hits_q[item_slot] <= slot_hits_q[item_slot] + item_hits;
      if (sched_disp_valid) slot_hits_q[sched_disp_slot] <= 0;
    end
  end

  // issue stalls between the last item of a job and the first of the next
  logic boundary_q;
  logic boundary_slot_q;
  wire  next_job_ready = boundary_q && sched_slot_valid[!boundary_slot_q];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      boundary_q <= 0;
      boundary_slot_q <= 0;
    end else if (lkp_term_valid) begin
      boundary_q <= lkp_term_last;
      boundary_slot_q <= lkp_term_slot;
    end
  end

  // credit loop and cand occupancy
  int credits_q;
  int cand_items_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      credits_q <= CREDITS;
      cand_items_q <= 0;
    end else begin
      credits_q <= credits_q - int'(lkp_term_valid) + int'(cand_credit_return);
      cand_items_q <= cand_items_q + int'(peak_valid[0]) - int'(cand_credit_return);
    end
  end

  // the cover points below are only as good as these shadow counts
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_sync_n) credits_q >= 0 && credits_q <= CREDITS)
  else fail($sformatf("credit count %0d outside 0 to %0d", credits_q, CREDITS));

  a_cand_items_range :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    cand_items_q >= 0 && cand_items_q <= CREDITS)
  else fail($sformatf("%0d items held in the candidate unit", cand_items_q));

  // read tags and spectrum bursts
  wire ar_beat = axi_arvalid && axi_arready;
  wire r_beat = axi_rvalid && axi_rready;
  wire ar_spectrum = ar_beat && !axi_arid[6];
  wire r_spectrum_end = r_beat && axi_rlast && !axi_rid[6];
  int tags_used_q;
  int spectrum_bursts_q;
  int slot_bursts_q[2];
  logic [TAGS-1:0] tag_live_q;
  int unsigned tag_age_q[TAGS];
  int unsigned age_q;
  logic [QN-1:0] desc_read_q;
  logic r_mid_burst_q;
  logic out_of_order;

  always_comb begin
    out_of_order = 0;
    if (r_spectrum_end)
      for (int tag = 0; tag < TAGS; tag++) begin
        if (tag_live_q[tag] && tag != axi_rid[5:0] && tag_age_q[tag] < tag_age_q[axi_rid[5:0]])
          out_of_order = 1;
      end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      tags_used_q <= 0;
      spectrum_bursts_q <= 0;
      slot_bursts_q[0] <= 0;
      slot_bursts_q[1] <= 0;
      tag_live_q <= '0;
      age_q <= 0;
      desc_read_q <= '0;
      r_mid_burst_q <= 0;
    end else begin
      tags_used_q <= tags_used_q + int'(pref_tag_valid) - int'(rtn_tag_free_valid);
      spectrum_bursts_q <= spectrum_bursts_q + int'(ar_spectrum) - int'(r_spectrum_end);
      for (int slot = 0; slot < 2; slot++) begin
        slot_bursts_q[slot] <= slot_bursts_q[slot] + int'(pref_tag_valid && pref_tag_job == slot)
            - int'(rtn_land_valid && rtn_land_job == slot);
      end

      if (ar_spectrum) begin
        tag_live_q[axi_arid[5:0]] <= 1;
        tag_age_q[axi_arid[5:0]] <= age_q;
        age_q <= age_q + 1;
      end
      if (r_spectrum_end) tag_live_q[axi_rid[5:0]] <= 0;

      if (ar_beat && axi_arid[6]) desc_read_q[axi_arid[RSY_QW-1:0]] <= 1;
      if (r_beat && axi_rlast && axi_rid[6]) desc_read_q[axi_rid[RSY_QW-1:0]] <= 0;

      if (r_beat) r_mid_burst_q <= !axi_rlast;
      else r_mid_burst_q <= 0;
    end
  end

  a_tags_range :
  assert property (@(posedge clk) disable iff (!rst_sync_n) tags_used_q >= 0 && tags_used_q <= TAGS)
  else fail($sformatf("%0d read tags in use", tags_used_q));

  a_slot_bursts_range :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    slot_bursts_q[0] >= 0 && slot_bursts_q[1] >= 0)
  else fail("more landings than tags for a job slot");

  // abort while bursts of the slot are outstanding
  logic [1:0] abort_seen_q;
  logic abort_bursts;

  always_comb begin
    abort_bursts = 0;
    for (int slot = 0; slot < 2; slot++) begin
      if (sched_slot_valid[slot] && sched_slot_abort[slot] && !abort_seen_q[slot] &&
          slot_bursts_q[slot] > 0)
        abort_bursts = 1;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) abort_seen_q <= '0;
    else abort_seen_q <= sched_slot_abort & sched_slot_valid;
  end

  // write bursts, told apart by the done bit of a completion record
  wire w_beat = axi_wvalid && axi_wready;
  wire aw_beat = axi_awvalid && axi_awready;
  wire b_beat = axi_bvalid && axi_bready;
  logic w_first_q;
  logic w_completion_q;
  wire w_completion_first = w_first_q && &axi_wstrb && axi_wdata[31];
  wire w_completion = w_first_q ? w_completion_first : w_completion_q;
  wire completion_beat = w_beat && w_completion_first;
  wire [2:0] completion_status = axi_wdata[2:0];
  wire [31:0] completion_drop_spectrum = axi_wdata[4*32+:32];
  wire [31:0] completion_drop_interval = axi_wdata[5*32+:32];
  wire partial_strobe = w_beat && !w_completion && !(&axi_wstrb);

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      w_first_q <= 1;
      w_completion_q <= 0;
    end else if (w_beat) begin
      w_first_q <= axi_wlast;
      w_completion_q <= w_completion;
    end
  end

  // AW and W are paired in order, since W follows AW order, to learn the kind of each burst
  logic [6:0] aw_ids[$];
  logic [39:0] aw_starts[$];
  logic [39:0] aw_ends[$];
  logic w_kinds[$];
  logic [6:0] b_ids[$];
  logic b_kinds[$];
  logic [39:0] cand_end_q[QN];
  logic [QN-1:0] cand_end_valid_q;
  logic split_4k_q;
  logic ring_wrap_q;
  logic b_error_cand_q;
  logic b_error_completion_q;

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      aw_ids.delete();
      aw_starts.delete();
      aw_ends.delete();
      w_kinds.delete();
      b_ids.delete();
      b_kinds.delete();
      cand_end_valid_q <= '0;
      split_4k_q <= 0;
      ring_wrap_q <= 0;
      b_error_cand_q <= 0;
      b_error_completion_q <= 0;
    end else begin
      split_4k_q <= 0;
      ring_wrap_q <= 0;
      b_error_cand_q <= 0;
      b_error_completion_q <= 0;

      if (aw_beat) begin
        aw_ids.push_back(axi_awid);
        aw_starts.push_back(axi_awaddr);
        aw_ends.push_back(axi_awaddr + 40'((int'(axi_awlen) + 1) * (DW / 8)));
      end
      if (w_beat && w_first_q) w_kinds.push_back(w_completion_first);

      while (aw_ids.size() > 0 && w_kinds.size() > 0) begin
        logic [6:0] id;
        logic [39:0] start;
        logic [39:0] stop;
        logic kind;
        id = aw_ids.pop_front();
        start = aw_starts.pop_front();
        stop = aw_ends.pop_front();
        kind = w_kinds.pop_front();
        b_ids.push_back(id);
        b_kinds.push_back(kind);
        if (!kind && id < QN) begin
          if (cand_end_valid_q[id] && start == cand_end_q[id] && start[11:0] == 0) split_4k_q <= 1;
          if (cand_end_valid_q[id] && start < cand_end_q[id]) ring_wrap_q <= 1;
          cand_end_q[id] <= stop;
          cand_end_valid_q[id] <= 1;
        end
      end

      if (b_beat) begin
        for (int index = 0; index < b_ids.size(); index++) begin
          if (b_ids[index] == axi_bid) begin
            if (axi_bresp[1]) begin
              if (b_kinds[index]) b_error_completion_q <= 1;
              else b_error_cand_q <= 1;
            end
            b_ids.delete(index);
            b_kinds.delete(index);
            break;
          end
        end
      end
    end
  end

  // apb accesses
  wire apb_done = apb_psel && apb_penable && apb_pready;
  wire [15:0] apb_offset = {apb_paddr[15:2], 2'b00};
  wire [15:0] apb_queue_offset = apb_offset - RSY_REG_QBASE;
  wire [8:0] apb_queue = apb_queue_offset[15:7];
  wire [6:0] apb_register = apb_offset[6:0];
  wire apb_global = apb_offset <= RSY_REG_READ_BEATS_HI;
  wire apb_queue_mapped = apb_offset >= RSY_REG_QBASE && apb_queue < QN &&
      apb_register <= RSY_QR_WRITE_ERRORS;
  wire apb_unmapped = !apb_global && !apb_queue_mapped;
  wire ring_base_register = apb_register inside {RSY_QR_DESC_BASE_LO, RSY_QR_DESC_BASE_HI,
      RSY_QR_CAND_BASE_LO, RSY_QR_CAND_BASE_HI};
  wire ring_size_in_range = (apb_register == RSY_QR_DESC_SIZE && apb_pwdata inside {[1 : 15]}) ||
      (apb_register == RSY_QR_CAND_SIZE && apb_pwdata inside {[2 : 24]});
  wire ring_write_refused = apb_done && apb_pwrite && apb_pslverr && apb_queue_mapped &&
      (ring_base_register || ring_size_in_range);
  wire abort_write = apb_done && apb_pwrite && !apb_pslverr && apb_queue_mapped &&
      apb_register == RSY_QR_CTRL && apb_pwdata[RSY_QC_ABORT];
  wire abort_desc_read = abort_write && desc_read_q[apb_queue[RSY_QW-1:0]];

  // traffic seen at the last edge before reset
  logic rst_n_q;
  logic traffic_q;

  always @(posedge clk) begin
    rst_n_q   <= rst_n;
    traffic_q <= spectrum_bursts_q > 0 || |sched_slot_valid;
  end

  // cover points
  covergroup cg_dispatch @(posedge clk);
    cp_window: coverpoint disp_window iff (rst_sync_n && sched_disp_valid && disp_nbins != 0) {
      bins w1 = {1};
      bins w2 = {2};
      bins w3 = {3};
      bins w4 = {4};
      bins w5 = {5};
      bins w6 = {6};
      bins w7 = {7};
      bins w8 = {8};
    }
    cp_queue: coverpoint sched_disp_queue iff (rst_sync_n && sched_disp_valid) {
      bins queue[] = {[0 : QN - 1]};
    }
  endgroup

  covergroup cg_peak @(posedge clk iff (rst_sync_n && peak_item));
    cp_level1: coverpoint item_levels[0] {bins hit = {1};}
    cp_level2: coverpoint item_levels[1] {bins hit = {1};}
    cp_level3: coverpoint item_levels[2] {bins hit = {1};}
    cp_level4: coverpoint item_levels[3] {bins hit = {1};}
    cp_level5: coverpoint item_levels[4] {bins hit = {1};}
  endgroup

  covergroup cg_completion @(posedge clk iff (rst_sync_n && completion_beat));
    cp_status: coverpoint completion_status {
      bins ok = {RSY_ST_OK};
      bins invalid = {RSY_ST_INVALID};
      bins read_error = {RSY_ST_READ_ERROR};
      bins write_error = {RSY_ST_WRITE_ERROR};
      bins aborted = {RSY_ST_ABORTED};
    }
  endgroup

  covergroup cg_read_error @(posedge clk iff (rst_sync_n && r_beat && axi_rresp[1]));
    cp_resp: coverpoint axi_rresp {bins slverr = {2'b10}; bins decerr = {2'b11};}
    cp_stream: coverpoint axi_rid[6] {bins spectrum = {0}; bins descriptor = {1};}
    x_resp_stream: cross cp_resp, cp_stream;
  endgroup

  cg_dispatch cg_dispatch_inst = new();
  cg_peak cg_peak_inst = new();
  cg_completion cg_completion_inst = new();
  cg_read_error cg_read_error_inst = new();

  // datapath and peaks
  c_all_levels_hit :
  cover property (@(posedge clk) disable iff (!rst_sync_n) peak_item && &peak_hit);

  c_plateau_hit :
  cover property (@(posedge clk) disable iff (!rst_sync_n) plateau);

  c_hit_bin_zero :
  cover property (@(posedge clk) disable iff (!rst_sync_n) peak_item && |peak_hit && item_bin == 0);

  c_hit_last_bin :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    peak_item && |peak_hit && item_bin == item_nbins - 1'b1);

  c_hit_below_n :
  cover property (@(posedge clk) disable iff (!rst_sync_n) peak_item && hit_below_n);

  c_nbins_one_beat :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    sched_disp_valid && disp_nbins == NW'(RSY_BEAT_BINS));

  c_window_change_b2b :
  cover property (@(posedge clk) disable iff (!rst_sync_n) window_change_b2b);

  // issue and credit
  c_stall_lane_boundary :
  cover property (@(posedge clk) disable iff (!rst_sync_n) next_job_ready && lkp_count_stall_lane);

  c_stall_credit_boundary :
  cover property (@(posedge clk) disable iff (!rst_sync_n) next_job_ready && lkp_count_stall_credit);

  c_credit_zero :
  cover property (@(posedge clk) disable iff (!rst_sync_n) credits_q == 0);

  c_cand_near_full :
  cover property (@(posedge clk) disable iff (!rst_sync_n) cand_items_q >= NEAR_FULL);

  c_charge_nonzero :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    lkp_charge_valid && lkp_charge_cycles != 0);

  // quotas
  c_quota_spectrum_drop :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    completion_beat && completion_drop_spectrum != 0);

  c_quota_last_item :
  cover property (@(posedge clk) disable iff (!rst_sync_n) quota_last_item);

  c_quota_interval_drop :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    completion_beat && completion_drop_interval != 0);

  // aborts and errors
  c_abort_desc_read :
  cover property (@(posedge clk) disable iff (!rst_sync_n) abort_desc_read);

  c_abort_bursts :
  cover property (@(posedge clk) disable iff (!rst_sync_n) abort_bursts);

  c_b_error_cand :
  cover property (@(posedge clk) disable iff (!rst_sync_n) b_error_cand_q);

  c_b_error_completion :
  cover property (@(posedge clk) disable iff (!rst_sync_n) b_error_completion_q);

  // axi
  c_tags_exhausted :
  cover property (@(posedge clk) disable iff (!rst_sync_n) tags_used_q == TAGS);

  c_read_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_sync_n) out_of_order);

  c_r_stall_mid_burst :
  cover property (@(posedge clk) disable iff (!rst_sync_n) r_mid_burst_q && !r_beat);

  c_write_split_4k :
  cover property (@(posedge clk) disable iff (!rst_sync_n) split_4k_q);

  c_write_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ring_wrap_q);

  c_write_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_sync_n) partial_strobe);

  // apb
  c_pslverr_unmapped :
  cover property (@(posedge clk) disable iff (!rst_sync_n) apb_done && apb_pslverr && apb_unmapped);

  c_pslverr_ring_busy :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ring_write_refused);

  // reset and job slots
  c_reset_in_traffic :
  cover property (@(posedge clk) !rst_n && rst_n_q && traffic_q);

  c_both_slots_busy :
  cover property (@(posedge clk) disable iff (!rst_sync_n) &sched_slot_valid);
endmodule

bind rsy_top rsy_cover u_cover (.*);

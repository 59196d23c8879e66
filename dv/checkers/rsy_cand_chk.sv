module rsy_cand_chk #(
  parameter int QN = 8,
  parameter int JS = 2,
  parameter int IDW = 7,
  parameter int AW = 40,
  parameter int DW = 512,
  parameter int SW = 64,
  parameter int DEPTH = 64,
  parameter int MAX_OUTSTANDING = 16,
  parameter int IDXW = 3
) (
  input logic clk,
  input logic rst_n,
  input logic apb_psel,
  input logic apb_penable,
  input logic apb_pready,
  input logic apb_pslverr,
  input logic axi_awvalid,
  input logic axi_awready,
  input logic [IDW-1:0] axi_awid,
  input logic [AW-1:0] axi_awaddr,
  input logic [7:0] axi_awlen,
  input logic [2:0] axi_awsize,
  input logic [1:0] axi_awburst,
  input logic axi_wvalid,
  input logic axi_wready,
  input logic [DW-1:0] axi_wdata,
  input logic [SW-1:0] axi_wstrb,
  input logic axi_wlast,
  input logic axi_bvalid,
  input logic axi_bready,
  input logic peak_valid,
  input logic [1:0] cand_credit_return,
  input logic [JS-1:0] cand_job_done,
  input logic item_valid,
  input logic filt_push_valid,
  input logic filt_credit,
  input logic [7:0] entry_count,
  input logic entry_valid,
  input logic entry_pop,
  input logic [6:0] entry_ram_count,
  input logic pack_beat_valid,
  input logic [6:0] beat_ram_count,
  input logic beat_valid,
  input logic beat_pop,
  input logic pack_burst_valid,
  input logic burst_in_ready,
  input logic burst_valid,
  input logic burst_pop,
  input logic [QN-1:0] tag_valid,
  input logic order_in_ready,
  input logic aw_cmpl,
  input logic aw_slot,
  input logic b_cmpl,
  input logic b_slot,
  input logic [IDW-1:0] axi_bid,
  input logic [1:0] pack_position,
  input logic [1:0] pack_index,
  input logic [2:0] pack_used,
  input logic [2:0] pack_left,
  input logic [2:0] pack_pick_base,
  input logic [3:0] pack_end
);

  wire aw_fire = axi_awvalid && axi_awready;
  wire w_fire = axi_wvalid && axi_wready;
  wire b_fire = axi_bvalid && axi_bready;

  // reset
  property p_quiet_in_reset;
    @(posedge clk) !rst_n |-> !axi_awvalid && !axi_wvalid && !axi_bready && !apb_pready;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset);

  // apb
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable);
  // disable iff sees the released reset at the release edge itself, while the
  // bank's flops still see it asserted, so start checking one cycle later
  logic out_of_reset_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset_q <= 1'b0;
    else out_of_reset_q <= 1'b1;
  end

  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!out_of_reset_q)
    out_of_reset_q && apb_psel && apb_penable && !apb_pready |=> apb_pready);
  // an access still open in the first cycle after release has two wait states
  a_held_access_at_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && !out_of_reset_q && apb_psel && apb_penable |=> !apb_pready ##1 apb_pready);
  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  // axi payload holds while stalled
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid && !axi_awready |=> axi_awvalid
      && $stable(
    {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst}
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
    {axi_wdata, axi_wstrb, axi_wlast}
  ));

  // write bursts in flight and beat counts
  int   outstanding;
  int   pending_lengths [$];
  int   beat_index;
  logic w_has_burst;
  logic w_last_expected;

  always_comb begin
    w_has_burst = (pending_lengths.size() != 0);
    w_last_expected = w_has_burst && (beat_index == pending_lengths[0]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
      pending_lengths.delete();
      beat_index <= 0;
    end else begin
      outstanding <= outstanding + (aw_fire ? 1 : 0) - (b_fire ? 1 : 0);
      if (aw_fire) pending_lengths.push_back(int'(axi_awlen));
      if (w_fire && w_has_burst) begin
        if (axi_wlast) begin
          void'(pending_lengths.pop_front());
          beat_index <= 0;
        end else begin
          beat_index <= beat_index + 1;
        end
      end
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> w_has_burst);
  a_wlast_on_count :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> (axi_wlast == w_last_expected));
  a_outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= MAX_OUTSTANDING);
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_fire |-> outstanding > 0 && tag_valid[axi_bid[$clog2(
    QN
  )-1:0]]);

  // fifos
  a_entries_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) filt_push_valid |-> entry_ram_count < DEPTH);
  a_entries_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) entry_pop |-> entry_valid);
  a_beats_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) pack_beat_valid |-> beat_ram_count < DEPTH);
  a_beats_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) beat_pop |-> beat_valid);
  a_bursts_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) pack_burst_valid |-> burst_in_ready);
  a_bursts_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) burst_pop |-> burst_valid);
  a_order_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> order_in_ready);

  // credit accounting: every item is either in flight, in the fifo, or returned
  longint items_in;
  longint credits_back;
  longint credit_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      items_in <= 0;
      credits_back <= 0;
    end else begin
      items_in <= items_in + (peak_valid ? 1 : 0);
      credits_back <= credits_back + cand_credit_return;
    end
  end

  always_comb begin
    credit_held = longint'(item_valid) + longint'(filt_push_valid) + longint'(filt_credit)
                + longint'(entry_count) + longint'(cand_credit_return);
  end

  a_credit_closed :
  assert property (@(posedge clk) disable iff (!rst_n) items_in - credits_back == credit_held);
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) items_in - credits_back <= DEPTH);

  // completion only after every candidate response of its job
  int candidate_bursts[JS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < JS; slot++) candidate_bursts[slot] <= 0;
    end else begin
      for (int slot = 0; slot < JS; slot++) begin
        candidate_bursts[slot] <= candidate_bursts[slot]
          + ((aw_fire && !aw_cmpl && aw_slot == slot) ? 1 : 0)
          - ((b_fire && !b_cmpl && b_slot == slot) ? 1 : 0);
      end
    end
  end

  // the packer's own copy of the beat position follows the current queue's ring index
  localparam int RPB_W = (SW / 16 == 4) ? 2 : 1;
  a_pack_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_position[RPB_W-1:0] == pack_index[RPB_W-1:0]);
  // and its record selects follow the records used and left
  wire [2:0] position_wide = 3'(pack_position[RPB_W-1:0]);
  wire [2:0] pick_base = pack_used - position_wide;
  a_pack_pick_base :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_pick_base[IDXW-1:0] == pick_base[IDXW-1:0]);
  a_pack_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_end == 4'(position_wide) + 4'(pack_left));

  a_completion_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_fire && aw_cmpl |-> candidate_bursts[aw_slot] == 0);
  a_done_after_completion_b :
  assert property (@(posedge clk) disable iff (!rst_n) cand_job_done != '0 |-> $past(
    b_fire && b_cmpl
  ));

endmodule

bind rsy_cand rsy_cand_chk #(
  .QN (RSY_QUEUES),
  .JS (RSY_JOB_SLOTS),
  .IDW(RSY_AXI_IDW),
  .AW (RSY_AXI_AW),
  .DW (RSY_AXI_DW),
  .SW (RSY_AXI_SW),
  .IDXW((RSY_LEVELS > 4) ? 3 : 2)
) u_rsy_cand_chk (
  .clk               (clk),
  .rst_n             (rst_n),
  .apb_psel          (apb_psel),
  .apb_penable       (apb_penable),
  .apb_pready        (apb_pready),
  .apb_pslverr       (apb_pslverr),
  .axi_awvalid       (axi_awvalid),
  .axi_awready       (axi_awready),
  .axi_awid          (axi_awid),
  .axi_awaddr        (axi_awaddr),
  .axi_awlen         (axi_awlen),
  .axi_awsize        (axi_awsize),
  .axi_awburst       (axi_awburst),
  .axi_wvalid        (axi_wvalid),
  .axi_wready        (axi_wready),
  .axi_wdata         (axi_wdata),
  .axi_wstrb         (axi_wstrb),
  .axi_wlast         (axi_wlast),
  .axi_bvalid        (axi_bvalid),
  .axi_bready        (axi_bready),
  .peak_valid        (peak_valid),
  .cand_credit_return(cand_credit_return),
  .cand_job_done     (cand_job_done),
  .item_valid        (u_filter.item_valid_s1),
  .filt_push_valid   (filt_push_valid),
  .filt_credit       (filt_credit),
  .entry_count       (entry_count),
  .entry_valid       (entry_valid),
  .entry_pop         (entry_pop),
  .entry_ram_count   (u_entries.ram_count),
  .pack_beat_valid   (pack_beat_valid),
  .beat_ram_count    (u_beats.ram_count),
  .beat_valid        (beat_valid),
  .beat_pop          (beat_pop),
  .pack_burst_valid  (pack_burst_valid),
  .burst_in_ready    (burst_in_ready),
  .burst_valid       (burst_valid),
  .burst_pop         (burst_pop),
  .tag_valid         (u_axi.tag_valid),
  .order_in_ready    (u_axi.order_in_ready),
  .aw_cmpl           (u_axi.aw_cmpl_q),
  .aw_slot           (u_axi.aw_slot_q),
  .b_cmpl            (u_axi.b_cmpl),
  .b_slot            (u_axi.b_slot),
  .axi_bid           (axi_bid),
  .pack_position     (2'(u_pack.position)),
  .pack_index        (u_pack.index[1:0]),
  .pack_used         (u_pack.cur_used_q),
  .pack_left         (u_pack.cur_left_q),
  .pack_pick_base    (3'(u_pack.pick_base_q)),
  .pack_end          (u_pack.cur_end_q)
);

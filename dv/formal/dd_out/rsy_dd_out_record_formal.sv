module rsy_dd_out_record_formal (
  input logic clk,
  input logic job_start,
  input logic job_invalid,
  input logic job_stop,
  input logic [2:0] job_status,
  input logic [31:0] job_tag,
  input logic fetch_rows_idle,
  input logic all_issued,
  input logic rounds_empty,
  input logic issue,
  input logic aw_pending,
  input logic aw_busy,
  input logic wbeat,
  input logic [4:0] wbeat_sat,
  input logic axi_bvalid,
  input logic [1:0] axi_bresp
);
  `include "rsy_dd_params.vh"

  localparam int DW = RSY_DD_AXI_DW;

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  logic job_active;
  logic axi_bready;
  logic aw_room;
  logic rec_start;
  logic rec_push;
  logic [DW-1:0] rec_data;
  logic rec_last;
  logic out_write_error;
  logic out_record_offer;
  logic out_done;
  logic [1:0] out_done_resp;
  logic out_writes_idle;
  logic out_wbeat;
  logic [RSY_DD_SAT_INC_W-1:0] out_sat_inc;

  rsy_dd_out_rec u_rec (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_start       (job_start),
    .job_active      (job_active),
    .job_invalid     (job_invalid),
    .job_stop        (job_stop),
    .job_status      (job_status),
    .job_tag         (job_tag),
    .fetch_rows_idle (fetch_rows_idle),
    .all_issued      (all_issued),
    .rounds_empty    (rounds_empty),
    .issue           (issue),
    .aw_pending      (aw_pending),
    .aw_busy         (aw_busy),
    .wbeat           (wbeat),
    .wbeat_sat       (wbeat_sat),
    .axi_bvalid      (axi_bvalid),
    .axi_bready      (axi_bready),
    .axi_bresp       (axi_bresp),
    .aw_room         (aw_room),
    .rec_start       (rec_start),
    .rec_push        (rec_push),
    .rec_data        (rec_data),
    .rec_last        (rec_last),
    .out_write_error (out_write_error),
    .out_record_offer(out_record_offer),
    .out_done        (out_done),
    .out_done_resp   (out_done_resp),
    .out_writes_idle (out_writes_idle),
    .out_wbeat       (out_wbeat),
    .out_sat_inc     (out_sat_inc)
  );

  // job control as rsy_dd_job drives it
  logic active_q;
  logic job_active_past_q;
  logic job_stop_past_q;
  logic invalid_q;

  assign job_active = job_start || active_q;

  // the record as seen at the ports: first AW offer, then its B
  logic record_q;
  logic recorded_q;
  logic [7:0] owed_q;
  logic rows_idle_q;
  logic done_q;
  logic issued_q;
  logic b_fire;

  assign b_fire = axi_bvalid && axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      job_active_past_q <= 1'b0;
      job_stop_past_q <= 1'b0;
      record_q <= 1'b0;
      recorded_q <= 1'b0;
      owed_q <= '0;
      rows_idle_q <= 1'b0;
      done_q <= 1'b0;
      issued_q <= 1'b0;
    end else begin
      active_q <= job_active && !out_done;
      job_active_past_q <= job_active;
      job_stop_past_q <= job_stop;
      if (out_record_offer) begin
        record_q <= 1'b1;
      end else if (b_fire) begin
        record_q <= 1'b0;
      end
      if (job_start) begin
        recorded_q <= 1'b0;
      end else if (out_record_offer) begin
        recorded_q <= 1'b1;
      end
      owed_q <= owed_q + 8'(issue) - 8'(b_fire && !record_q && !out_record_offer);
      rows_idle_q <= fetch_rows_idle;
      done_q <= b_fire && record_q;
      issued_q <= all_issued;
    end
    invalid_q <= job_invalid;
  end

  // neighbours: the job unit, the scheduler and the memory
  always_comb begin
    if (init_q) begin
      assume (!job_start && !job_stop && !issue);
    end else begin
      if (job_start) assume (!job_active_past_q && !job_stop);
      if (!job_start) assume (job_invalid == invalid_q);
      if (job_stop && !job_stop_past_q) assume (job_active_past_q);
      if (job_stop_past_q && !job_start) assume (job_stop);

      // an output burst is committed only for a running job before its record, and never
      // with the record's own AW, which waits in the address slot until it is taken
      if (issue) assume (job_active && !job_start && !recorded_q && !u_rec.rec_start && !u_rec.record_busy_q);
      if (issue) assume (owed_q < 8'(RSY_DD_WR_OUTSTANDING));

      // a B only for an offered burst whose W beats have gone
      if (axi_bvalid) assume (owed_q != '0 || (record_q && !out_record_offer));
    end
  end

  // the record's start conditions as the interface states them
  logic start_ready;
  logic start_ready_q;

  assign start_ready = job_active && !job_start && fetch_rows_idle && rounds_empty &&
      (owed_q == '0) && !recorded_q && !out_record_offer &&
      (job_invalid || all_issued || job_stop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_ready_q <= 1'b0;
    end else begin
      start_ready_q <= start_ready;
    end
  end

  always_comb begin
    if (rst_n) begin
      // progress: the record starts in the cycle its conditions hold, and is offered in the next
      if (start_ready) assert (rec_start);
      if (start_ready_q) assert (out_record_offer);

      // 2: the record is offered once per job, after the last output B and the last row read
      if (out_record_offer) begin
        assert (owed_q == '0 && rows_idle_q && !recorded_q && job_active);
        assert (invalid_q || issued_q || job_stop_past_q);
      end

      // its B ends the job, and no other B is taken for it
      assert (out_done == done_q);
      if (record_q) assert (owed_q == '0);

      // helper invariants that carry the induction
      assert (owed_q == 8'(u_rec.outstanding_q) && owed_q <= 8'(RSY_DD_WR_OUTSTANDING));
      assert (u_rec.record_busy_q == (record_q || out_record_offer));
      if (record_q || out_record_offer) assert (recorded_q || out_record_offer);
      if (record_q) assert (active_q && !job_start);
      if (u_rec.record_started_q && !out_record_offer) assert (recorded_q);
      assert (u_rec.out_record_offer == out_record_offer);
      if (recorded_q) assert (u_rec.record_started_q);
      if (!job_active) assert (!record_q || done_q == 1'b0);
      if (!recorded_q && !out_record_offer) assert (!u_rec.record_started_q);
    end
  end

endmodule

module rsy_dd_job_chk #(
  parameter int AW = 40,
  parameter int PTR_W = 16,
  parameter int SW = 3,
  parameter int DSIZE_W = 4
) (
  input logic clk,
  input logic rst_n,
  input logic regs_enable,
  input logic regs_abort,
  input logic regs_enable_set,
  input logic regs_enable_clear,
  input logic regs_ring_write,
  input logic regs_tail_write,
  input logic [DSIZE_W-1:0] regs_desc_size,
  input logic [PTR_W-1:0] regs_desc_tail,
  input logic fetch_desc_ack,
  input logic fetch_table_error,
  input logic rtn_desc_valid,
  input logic rtn_desc_last,
  input logic out_record_offer,
  input logic out_done,
  input logic [PTR_W-1:0] job_head,
  input logic job_busy,
  input logic job_abort_done,
  input logic job_halt_desc,
  input logic job_halt_completion,
  input logic job_ev_done,
  input logic job_ev_error,
  input logic job_ev_halt,
  input logic job_ev_read_error,
  input logic job_ev_write_error,
  input logic job_ev_abort_done,
  input logic job_start,
  input logic job_active,
  input logic job_invalid,
  input logic job_stop,
  input logic [SW-1:0] job_status,
  input logic job_next_table,
  input logic job_table,
  input logic job_next_discard,
  input logic job_next_wait,
  input logic job_desc_req,
  input logic [AW-1:0] job_desc_addr_req,
  input logic [PTR_W-1:0] fetch_ptr_q,
  input logic [PTR_W-1:0] desc_index_q,
  input logic held_q,
  input logic pull,
  input logic desc_out_q,
  input logic desc_stop,
  input logic stale_q,
  input logic read_bad,
  input logic record_q,
  input logic abort_busy_q
);
  localparam logic [SW-1:0] ST_INVALID = 3'd1;
  localparam logic [SW-1:0] ST_READ_ERROR = 3'd3;
  localparam logic [SW-1:0] ST_WRITE_ERROR = 3'd4;
  localparam logic [SW-1:0] ST_ABORTED = 3'd5;

  // descriptor read handshake
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_desc_req && !fetch_desc_ack && !desc_stop |=> job_desc_req && $stable(job_desc_addr_req));

  // a request not yet offered is withdrawn when fetching stops, and an AR offered
  // before may still be accepted afterwards
  a_req_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n) desc_stop |=> !job_desc_req);

  a_ack_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_desc_ack |-> !desc_out_q);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) job_desc_req |-> !desc_out_q);

  a_beat_read :
  assert property (@(posedge clk) disable iff (!rst_n) rtn_desc_valid |-> desc_out_q);

  // an error read that was not cut off by an earlier abort halts the ring
  a_error_halts :
  assert property (@(posedge clk) disable iff (!rst_n)
    rtn_desc_valid && rtn_desc_last && read_bad && !stale_q && !regs_ring_write
        |=> job_halt_desc && job_ev_halt);

  a_req_address :
  assert property (@(posedge clk) disable iff (!rst_n) job_desc_req |-> job_desc_addr_req[5:0] == 6'd0);

  // ring pointers: fetch pointer runs ahead of the head by the running and held jobs
  a_ring_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_ptr_q == PTR_W'(job_head + PTR_W'(job_active) + PTR_W'(held_q)));

  a_head_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_ev_done |-> job_head == PTR_W'($past(job_head) + 1'b1));

  // job start and end
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |=> !job_start);

  a_start_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_start |-> job_active && !job_stop && !record_q);

  a_active_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(job_active) |-> job_start);

  a_start_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_start |-> $past(regs_enable && !regs_enable_clear && !regs_abort && !regs_ring_write
                        && !job_halt_desc && !job_halt_completion && !abort_busy_q));

  a_done_active :
  assert property (@(posedge clk) disable iff (!rst_n) out_done |-> job_active);

  a_active_fall :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_active && !out_done |=> job_active);

  a_done_ends :
  assert property (@(posedge clk) disable iff (!rst_n) out_done |=> !job_active && job_ev_done);

  a_offer_active :
  assert property (@(posedge clk) disable iff (!rst_n) out_record_offer |-> job_active);

  // status
  a_status_code :
  assert property (@(posedge clk) disable iff (!rst_n) job_status <= ST_ABORTED);

  a_status_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_q |=> job_start || $stable(job_status));

  a_invalid_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_active && job_invalid |-> job_status == ST_INVALID || job_status == ST_ABORTED);

  a_stop_held :
  assert property (@(posedge clk) disable iff (!rst_n) job_stop && !job_start |=> job_stop || job_start);

  // completion events
  a_error_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_ev_error || job_ev_read_error || job_ev_write_error |-> job_ev_done);

  a_counted_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_ev_read_error || job_ev_write_error |-> job_ev_error);

  a_error_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_ev_done |-> job_ev_read_error == ($past(job_status) == ST_READ_ERROR)
                    && job_ev_write_error == ($past(job_status) == ST_WRITE_ERROR));

  // abort and preview
  a_abort_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_ev_abort_done |-> job_abort_done && !job_active && !job_desc_req && !desc_out_q);

  // ABORT_DONE is left only by an ENABLE write once it is set, or by the next abort
  a_abort_done_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_abort_done && (regs_enable_set || regs_abort) |=> !job_abort_done);

  a_abort_done_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_abort_done && !regs_enable_set && !regs_abort |=> job_abort_done);

  // only a descriptor that the tail posts is read or started
  wire [PTR_W-1:0] index_gap = regs_desc_tail - desc_index_q - PTR_W'(1);
  wire index_posted = index_gap < (PTR_W'(1) << regs_desc_size);

  a_request_posted :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(job_desc_req) |-> $past(index_posted));

  a_start_posted :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> $past(index_posted));

  // no descriptor read starts while a dropped one may still return
  a_stale_no_request :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(job_desc_req) |-> !stale_q);

  // a table error stops the job in its own cycle, and comes only for a started job
  a_table_stop :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_table_error |-> job_stop);

  a_table_error_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_table_error |-> job_active && !job_start);

  a_abort_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) abort_busy_q |-> !job_abort_done);

  a_discard_preview :
  assert property (@(posedge clk) disable iff (!rst_n) job_next_discard |-> !job_next_table && !held_q);

  // the held descriptor is discarded only in a cycle in which its table read waits
  a_discard_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_q && (regs_abort || regs_ring_write || pull) |-> job_next_wait);

  a_wait_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_next_wait |-> held_q && (regs_abort || regs_ring_write || regs_tail_write));

  a_busy_active :
  assert property (@(posedge clk) disable iff (!rst_n) job_active |=> job_busy);

  // quiet in reset and two cycles after it, which proofs m43 and m46 rely on; the first
  // clock edge is exempt, because from a random start a register is cleared only by it
  logic first_edge_done = 1'b0;
  logic [1:0] released_q;

  always @(posedge clk) first_edge_done <= 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) released_q <= 2'd0;
    else if (released_q != 2'd2) released_q <= released_q + 2'd1;
  end

  a_quiet_after_reset :
  assert property (@(posedge clk) first_edge_done && released_q != 2'd2
    |-> !job_start && !job_active && !job_table && !job_next_table);
endmodule

bind rsy_dd_job rsy_dd_job_chk #(
  .AW     (RSY_DD_AXI_AW),
  .PTR_W  (RSY_DD_DPTR_W),
  .SW     (RSY_DD_STATUS_W),
  .DSIZE_W(RSY_DD_DSIZE_W)
) u_job_chk (
  .clk                (clk),
  .rst_n              (rst_n),
  .regs_enable        (regs_enable),
  .regs_abort         (regs_abort),
  .regs_enable_set    (regs_enable_set),
  .regs_enable_clear  (regs_enable_clear),
  .regs_ring_write    (regs_ring_write),
  .regs_tail_write    (regs_tail_write),
  .regs_desc_size     (regs_desc_size),
  .regs_desc_tail     (regs_desc_tail),
  .fetch_desc_ack     (fetch_desc_ack),
  .fetch_table_error  (fetch_table_error),
  .rtn_desc_valid     (rtn_desc_valid),
  .rtn_desc_last      (rtn_desc_last),
  .out_record_offer   (out_record_offer),
  .out_done           (out_done),
  .job_head           (job_head),
  .job_busy           (job_busy),
  .job_abort_done     (job_abort_done),
  .job_halt_desc      (job_halt_desc),
  .job_halt_completion(job_halt_completion),
  .job_ev_done        (job_ev_done),
  .job_ev_error       (job_ev_error),
  .job_ev_halt        (job_ev_halt),
  .job_ev_read_error  (job_ev_read_error),
  .job_ev_write_error (job_ev_write_error),
  .job_ev_abort_done  (job_ev_abort_done),
  .job_start          (job_start),
  .job_active         (job_active),
  .job_invalid        (job_invalid),
  .job_stop           (job_stop),
  .job_status         (job_status),
  .job_next_table     (job_next_table),
  .job_table          (job_table),
  .job_next_discard   (job_next_discard),
  .job_next_wait      (job_next_wait),
  .job_desc_req       (job_desc_req),
  .job_desc_addr_req  (job_desc_addr_req),
  .fetch_ptr_q        (fetch_ptr_q),
  .desc_index_q       (desc_index_q),
  .held_q             (held_q),
  .pull               (pull),
  .desc_out_q         (desc_out_q),
  .desc_stop          (desc_stop),
  .stale_q            (stale_q),
  .read_bad           (read_bad),
  .record_q           (record_q),
  .abort_busy_q       (abort_busy_q)
);

module rsy_dd_prog_job_formal (
  input logic clk,
  input logic regs_enable,
  input logic regs_abort,
  input logic regs_enable_set,
  input logic regs_enable_clear,
  input logic regs_ring_write,
  input logic regs_tail_write,
  input logic [39:0] regs_desc_base,
  input logic [3:0] regs_desc_size,
  input logic [15:0] regs_desc_tail,
  input logic fetch_desc_ack,
  input logic rtn_desc_valid,
  input logic [255:0] rtn_desc_data,
  input logic [1:0] rtn_desc_resp,
  input logic rtn_desc_last,
  input logic fetch_range,
  input logic fetch_table_error,
  input logic fetch_rows_idle,
  input logic fetch_idle,
  input logic rtn_row_error,
  input logic out_write_error,
  input logic out_record_offer,
  input logic out_done,
  input logic [1:0] out_done_resp,
  input logic out_writes_idle
);
  `include "rsy_dd_params.vh"

  // cycles from a descriptor's last beat to its hold
  localparam int CHECK_CYCLES = 5;

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  logic [15:0] job_head;
  logic job_busy;
  logic job_abort_done;
  logic job_halt_desc;
  logic job_halt_completion;
  logic job_ev_done;
  logic job_ev_error;
  logic job_ev_halt;
  logic job_ev_abort_done;
  logic job_ev_read_error;
  logic job_ev_write_error;
  logic job_start;
  logic job_active;
  logic job_invalid;
  logic job_stop;
  logic [2:0] job_status;
  logic [39:0] job_in_base;
  logic [39:0] job_out_base;
  logic [39:0] job_table_base;
  logic [31:0] job_in_pitch;
  logic [31:0] job_out_pitch;
  logic [24:0] job_len;
  logic [24:0] job_tout;
  logic [3:0] job_c;
  logic [3:0] job_s;
  logic [2:0] job_k;
  logic [3:0] job_shift;
  logic job_narrow;
  logic job_table;
  logic [31:0] job_tag;
  logic [39:0] job_desc_addr;
  logic job_next_table;
  logic [39:0] job_next_table_base;
  logic [3:0] job_next_c;
  logic job_next_discard;
  logic job_next_wait;
  logic job_desc_req;
  logic [39:0] job_desc_addr_req;

  rsy_dd_job u_job (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_enable        (regs_enable),
    .regs_abort         (regs_abort),
    .regs_enable_set    (regs_enable_set),
    .regs_enable_clear  (regs_enable_clear),
    .regs_ring_write    (regs_ring_write),
    .regs_tail_write    (regs_tail_write),
    .regs_desc_base     ({regs_desc_base[39:6], 6'd0}),
    .regs_desc_size     (regs_desc_size),
    .regs_desc_tail     (regs_desc_tail),
    .fetch_desc_ack     (fetch_desc_ack),
    .rtn_desc_valid     (rtn_desc_valid),
    .rtn_desc_data      (rtn_desc_data),
    .rtn_desc_resp      (rtn_desc_resp),
    .rtn_desc_last      (rtn_desc_last),
    .fetch_range        (fetch_range),
    .fetch_table_error  (fetch_table_error),
    .fetch_rows_idle    (fetch_rows_idle),
    .fetch_idle         (fetch_idle),
    .rtn_row_error      (rtn_row_error),
    .out_write_error    (out_write_error),
    .out_record_offer   (out_record_offer),
    .out_done           (out_done),
    .out_done_resp      (out_done_resp),
    .out_writes_idle    (out_writes_idle),
    .job_head           (job_head),
    .job_busy           (job_busy),
    .job_abort_done     (job_abort_done),
    .job_halt_desc      (job_halt_desc),
    .job_halt_completion(job_halt_completion),
    .job_ev_done        (job_ev_done),
    .job_ev_error       (job_ev_error),
    .job_ev_halt        (job_ev_halt),
    .job_ev_abort_done  (job_ev_abort_done),
    .job_ev_read_error  (job_ev_read_error),
    .job_ev_write_error (job_ev_write_error),
    .job_start          (job_start),
    .job_active         (job_active),
    .job_invalid        (job_invalid),
    .job_stop           (job_stop),
    .job_status         (job_status),
    .job_in_base        (job_in_base),
    .job_out_base       (job_out_base),
    .job_table_base     (job_table_base),
    .job_in_pitch       (job_in_pitch),
    .job_out_pitch      (job_out_pitch),
    .job_len            (job_len),
    .job_tout           (job_tout),
    .job_c              (job_c),
    .job_s              (job_s),
    .job_k              (job_k),
    .job_shift          (job_shift),
    .job_narrow         (job_narrow),
    .job_table          (job_table),
    .job_tag            (job_tag),
    .job_desc_addr      (job_desc_addr),
    .job_next_table     (job_next_table),
    .job_next_table_base(job_next_table_base),
    .job_next_c         (job_next_c),
    .job_next_discard   (job_next_discard),
    .job_next_wait      (job_next_wait),
    .job_desc_req       (job_desc_req),
    .job_desc_addr_req  (job_desc_addr_req)
  );

  // software leaves the engine alone: enabled, no disabling write, abort, ring write or
  // withdrawn slot
  logic quiet;
  logic done_ok;
  logic done_q;
  logic idle_after_done_q;
  logic [CHECK_CYCLES-1:0] check_q;

  assign quiet = regs_enable && !regs_enable_clear && !regs_abort && !regs_ring_write &&
      !u_job.pull && !u_job.abort_busy_q;
  assign done_ok = out_done && job_active && (out_done_resp == RSY_DD_RESP_OKAY) && quiet &&
      u_job.held_q && !u_job.halted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      idle_after_done_q <= 1'b0;
      check_q <= '0;
    end else begin
      done_q <= done_ok;
      idle_after_done_q <= done_q && quiet && fetch_rows_idle;
      check_q <= {check_q[CHECK_CYCLES-2:0], u_job.read_ok} &
          {CHECK_CYCLES{!regs_abort && !regs_ring_write && !u_job.pull}};
    end
  end

  // neighbours: the record's B only for a running job, an acceptance only for an offered
  // descriptor AR, and descriptor beats only for an accepted read
  always_comb begin
    if (init_q) begin
      assume (!fetch_desc_ack && !rtn_desc_valid && !out_done);
    end else begin
      if (out_done) assume (job_active && !job_start);
      if (fetch_desc_ack) assume (job_desc_req || u_job.offered_q);
      if (rtn_desc_valid) assume (u_job.desc_out_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      // the next job starts two cycles after the record's B when its descriptor is held
      if (idle_after_done_q) assert (job_start);
      if (done_q) assert (!job_active && u_job.held_q && !u_job.halted);

      // a descriptor is held five cycles after its last beat unless it is withdrawn
      if (check_q[CHECK_CYCLES-1]) assert (u_job.held_q);

      // the held descriptor stays until it starts or is withdrawn
      if (u_job.held_q) assert (!u_job.check_busy);

      // helper invariants
      if (check_q[0]) assert (u_job.u_check.s1_q);
      if (check_q[1]) assert (u_job.u_check.s2_q);
      if (check_q[2]) assert (u_job.u_check.s3_q);
      if (check_q[3]) assert (u_job.check_done);
      if (u_job.held_q) assert (!u_job.prep_q && !job_desc_req && !u_job.desc_out_q);
      if (u_job.held_q) assert (!u_job.offered_q);
      if (u_job.check_busy) assert (!u_job.prep_q && !job_desc_req && !u_job.desc_out_q);
      if (u_job.check_busy) assert (!u_job.offered_q);
      if (u_job.desc_out_q) assert (!job_desc_req && !u_job.offered_q);
    end
  end

endmodule

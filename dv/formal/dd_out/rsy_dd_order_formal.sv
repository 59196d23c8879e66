module rsy_dd_order_formal (
  input logic clk,
  // job unit inputs
  input logic regs_enable,
  input logic regs_abort,
  input logic regs_enable_set,
  input logic regs_enable_clear,
  input logic regs_ring_write,
  input logic regs_tail_write,
  input logic [39:0] regs_desc_base,
  input logic [3:0] regs_desc_size,
  input logic [15:0] regs_desc_tail,
  input logic rtn_desc_valid,
  input logic [255:0] rtn_desc_data,
  input logic [1:0] rtn_desc_resp,
  input logic rtn_desc_last,
  input logic rtn_row_error,
  input logic out_write_error,
  input logic out_record_offer,
  input logic out_done,
  input logic [1:0] out_done_resp,
  input logic out_writes_idle,
  // fetch unit inputs
  input logic axi_arready,
  input logic rtn_tag_free,
  input logic [4:0] rtn_tag_free_id,
  input logic rtn_table_valid,
  input logic [255:0] rtn_table_data,
  input logic [1:0] rtn_table_resp,
  input logic rtn_table_last,
  input logic [7:0] tree_slot_free
);
  `include "rsy_dd_params.vh"

  localparam int AW = RSY_DD_AXI_AW;
  localparam int R = RSY_DD_R;

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // job unit outputs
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
  logic [AW-1:0] job_in_base;
  logic [AW-1:0] job_out_base;
  logic [AW-1:0] job_table_base;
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
  logic [AW-1:0] job_desc_addr;
  logic job_next_table;
  logic [AW-1:0] job_next_table_base;
  logic [3:0] job_next_c;
  logic job_next_discard;
  logic job_next_wait;
  logic job_desc_req;
  logic [AW-1:0] job_desc_addr_req;

  // fetch unit outputs
  logic axi_arvalid;
  logic [6:0] axi_arid;
  logic [AW-1:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic fetch_desc_ack;
  logic fetch_tag_valid;
  logic [4:0] fetch_tag_id;
  logic [2:0] fetch_tag_ring;
  logic [2:0] fetch_tag_slot;
  logic [3:0] fetch_tag_word;
  logic [R-1:0] fetch_stream_valid;
  logic [R*RSY_DD_BURST_W-1:0] fetch_stream_word;
  logic [R*RSY_DD_LANE_W-1:0] fetch_stream_lane;
  logic fetch_range;
  logic fetch_table_error;
  logic fetch_rows_idle;
  logic fetch_idle;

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

  rsy_dd_fetch u_fetch (
    .clk                (clk),
    .rst_n              (rst_n),
    .axi_arvalid        (axi_arvalid),
    .axi_arready        (axi_arready),
    .axi_arid           (axi_arid),
    .axi_araddr         (axi_araddr),
    .axi_arlen          (axi_arlen),
    .axi_arsize         (axi_arsize),
    .axi_arburst        (axi_arburst),
    .job_start          (job_start),
    .job_active         (job_active),
    .job_invalid        (job_invalid),
    .job_stop           (job_stop),
    .job_in_base        (job_in_base),
    .job_table_base     (job_table_base),
    .job_in_pitch       (job_in_pitch),
    .job_len            (job_len),
    .job_tout           (job_tout),
    .job_c              (job_c),
    .job_s              (job_s),
    .job_k              (job_k),
    .job_narrow         (job_narrow),
    .job_table          (job_table),
    .job_next_table     (job_next_table),
    .job_next_table_base(job_next_table_base),
    .job_next_c         (job_next_c),
    .job_next_discard   (job_next_discard),
    .job_next_wait      (job_next_wait),
    .job_desc_req       (job_desc_req),
    .job_desc_addr_req  (job_desc_addr_req),
    .rtn_tag_free       (rtn_tag_free),
    .rtn_tag_free_id    (rtn_tag_free_id),
    .rtn_table_valid    (rtn_table_valid),
    .rtn_table_data     (rtn_table_data),
    .rtn_table_resp     (rtn_table_resp),
    .rtn_table_last     (rtn_table_last),
    .tree_slot_free     (tree_slot_free),
    .fetch_desc_ack     (fetch_desc_ack),
    .fetch_tag_valid    (fetch_tag_valid),
    .fetch_tag_id       (fetch_tag_id),
    .fetch_tag_ring     (fetch_tag_ring),
    .fetch_tag_slot     (fetch_tag_slot),
    .fetch_tag_word     (fetch_tag_word),
    .fetch_stream_valid (fetch_stream_valid),
    .fetch_stream_word  (fetch_stream_word),
    .fetch_stream_lane  (fetch_stream_lane),
    .fetch_range        (fetch_range),
    .fetch_table_error  (fetch_table_error),
    .fetch_rows_idle    (fetch_rows_idle),
    .fetch_idle         (fetch_idle)
  );

  logic running_q;
  logic rows_idle_q;
  logic row_ar;
  logic row_ar_q;
  logic run_q;

  // the return router frees a tag only while some burst is open
  logic [5:0] open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + 6'(fetch_tag_valid) - 6'(rtn_tag_free);
    end
  end

  always_comb begin
    if (rtn_tag_free) assume (open_q != '0);
  end

  // the output writer: one record per running job, offered once, then its B
  logic record_q;
  logic offered_q;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      record_q <= 1'b0;
      offered_q <= 1'b0;
    end else begin
      if (out_record_offer) offered_q <= 1'b1;
      if (out_done) record_q <= 1'b0;
      else if (out_record_offer) record_q <= 1'b1;
    end
  end

  always_comb begin
    if (out_record_offer) assume (job_active && !job_start && !offered_q && rows_idle_q);
    if (out_done) assume (record_q && !job_start);
  end

  // the job order as seen from the ports: a job runs from its start to its record's B

  assign row_ar = axi_arvalid && axi_arid < RSY_DD_DESC_ID;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      rows_idle_q <= 1'b1;
      row_ar_q <= 1'b0;
      run_q <= 1'b0;
    end else begin
      run_q <= job_active && !job_stop;
      if (job_start) running_q <= 1'b1;
      else if (out_done && job_active) running_q <= 1'b0;
      rows_idle_q <= fetch_rows_idle;
      row_ar_q <= row_ar && !axi_arready;
    end
  end

  always_comb begin
    if (rst_n) begin
      // 2: a job starts only after the previous record's B, with no row read left
      if (job_start) assert (!running_q && rows_idle_q);
      assert (job_active == (running_q || job_start));

      // 2: a row read is taken only in a cycle of a running job that has not
      // stopped, and holds the rows busy while it waits
      if (row_ar && !row_ar_q) assert (run_q);
      if (row_ar) assert (!fetch_rows_idle);
    end
  end

  // helper invariants that carry the induction
  always_comb begin
    if (rst_n) begin
      assert (32'(u_fetch.u_tags.count_q) + 32'(open_q) +
              32'(axi_arvalid && u_fetch.u_ar.row_q) == 32);
      if (axi_arvalid) begin
        assert (u_fetch.u_ar.desc_q == (axi_arid == RSY_DD_DESC_ID));
        assert (u_fetch.u_ar.row_q == (axi_arid < RSY_DD_DESC_ID));
        assert (!(u_fetch.u_ar.desc_q && u_fetch.u_ar.row_q));
      end
      assert (u_fetch.u_tags.count_q <= 6'd32);
      if (record_q) assert (running_q);
    end
  end

endmodule

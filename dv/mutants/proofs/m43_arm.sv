`include "rsy_dd_params.vh"

// The design and the faulty copy of the table reader side by side on the same inputs. Their
// job_next_table comes from the job unit itself, and every other input is free.
module m43_arm (
  input wire clk,
  input wire rst_n,
  input wire job_start,
  input wire job_run,
  input wire job_go,
  input wire job_invalid,
  input wire job_table,
  input wire [RSY_DD_AXI_AW-1:0] job_table_base,
  input wire [3:0] job_c,
  input wire [RSY_DD_AXI_AW-1:0] job_next_table_base,
  input wire [3:0] job_next_c,
  input wire job_next_discard,
  input wire job_next_wait,
  input wire rtn_table_valid,
  input wire [RSY_DD_AXI_DW-1:0] rtn_table_data,
  input wire [1:0] rtn_table_resp,
  input wire rtn_table_last,
  input wire tab_rd_valid,
  input wire [RSY_DD_CROW_W-RSY_DD_LOG2R-2:0] tab_rd_beat,
  input wire tab_rd_half,
  input wire tab_rd_last,
  input wire tab_take,
  input wire regs_enable,
  input wire regs_abort,
  input wire regs_enable_set,
  input wire regs_enable_clear,
  input wire regs_ring_write,
  input wire regs_tail_write,
  input wire [RSY_DD_AXI_AW-1:0] regs_desc_base,
  input wire [RSY_DD_DSIZE_W-1:0] regs_desc_size,
  input wire [RSY_DD_DPTR_W-1:0] regs_desc_tail,
  input wire fetch_desc_ack,
  input wire rtn_desc_valid,
  input wire [RSY_DD_AXI_DW-1:0] rtn_desc_data,
  input wire [1:0] rtn_desc_resp,
  input wire rtn_desc_last,
  input wire fetch_range,
  input wire fetch_table_error,
  input wire fetch_rows_idle,
  input wire fetch_idle,
  input wire rtn_row_error,
  input wire out_write_error,
  input wire out_record_offer,
  input wire out_done,
  input wire [1:0] out_done_resp,
  input wire out_writes_idle
);
  localparam SLICE_W = RSY_DD_R * RSY_DD_OFFSET_W;
  localparam MACROS = RSY_DD_AXI_DW / 256;

  wire job_next_table;

  rsy_dd_job u_job (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_enable        (regs_enable),
    .regs_abort         (regs_abort),
    .regs_enable_set    (regs_enable_set),
    .regs_enable_clear  (regs_enable_clear),
    .regs_ring_write    (regs_ring_write),
    .regs_tail_write    (regs_tail_write),
    .regs_desc_base     (regs_desc_base),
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
    .job_head           (),
    .job_busy           (),
    .job_abort_done     (),
    .job_halt_desc      (),
    .job_halt_completion(),
    .job_ev_done        (),
    .job_ev_error       (),
    .job_ev_halt        (),
    .job_ev_abort_done  (),
    .job_ev_read_error  (),
    .job_ev_write_error (),
    .job_start          (),
    .job_active         (),
    .job_invalid        (),
    .job_stop           (),
    .job_status         (),
    .job_in_base        (),
    .job_out_base       (),
    .job_table_base     (),
    .job_in_pitch       (),
    .job_out_pitch      (),
    .job_len            (),
    .job_tout           (),
    .job_c              (),
    .job_s              (),
    .job_k              (),
    .job_shift          (),
    .job_narrow         (),
    .job_table          (),
    .job_tag            (),
    .job_desc_addr      (),
    .job_next_table     (job_next_table),
    .job_next_table_base(),
    .job_next_c         (),
    .job_next_discard   (),
    .job_next_wait      (),
    .job_desc_req       (),
    .job_desc_addr_req  ()
  );

  // outputs of each copy
  wire gold_rd_ready;
  wire [SLICE_W-1:0] gold_rd_data;
  wire gold_req_valid;
  wire [RSY_DD_AXI_AW-1:0] gold_req_addr;
  wire [RSY_DD_BURST_W:0] gold_req_len;
  wire gold_error;
  wire gold_error_next;
  wire gold_run_idle;
  wire gold_idle;
  wire gate_rd_ready;
  wire [SLICE_W-1:0] gate_rd_data;
  wire gate_req_valid;
  wire [RSY_DD_AXI_AW-1:0] gate_req_addr;
  wire [RSY_DD_BURST_W:0] gate_req_len;
  wire gate_error;
  wire gate_error_next;
  wire gate_run_idle;
  wire gate_idle;

  rsy_dd_fetch_table_gold gold (
    .clk                (clk),
    .rst_n              (rst_n),
    .job_start          (job_start),
    .job_run            (job_run),
    .job_go             (job_go),
    .job_invalid        (job_invalid),
    .job_table          (job_table),
    .job_table_base     (job_table_base),
    .job_c              (job_c),
    .job_next_table     (job_next_table),
    .job_next_table_base(job_next_table_base),
    .job_next_c         (job_next_c),
    .job_next_discard   (job_next_discard),
    .job_next_wait      (job_next_wait),
    .rtn_table_valid    (rtn_table_valid),
    .rtn_table_data     (rtn_table_data),
    .rtn_table_resp     (rtn_table_resp),
    .rtn_table_last     (rtn_table_last),
    .tab_rd_valid       (tab_rd_valid),
    .tab_rd_beat        (tab_rd_beat),
    .tab_rd_half        (tab_rd_half),
    .tab_rd_last        (tab_rd_last),
    .tab_rd_ready       (gold_rd_ready),
    .tab_rd_data        (gold_rd_data),
    .tab_take           (tab_take),
    .tab_req_valid      (gold_req_valid),
    .tab_req_addr       (gold_req_addr),
    .tab_req_len        (gold_req_len),
    .tab_error          (gold_error),
    .tab_error_next     (gold_error_next),
    .tab_run_idle       (gold_run_idle),
    .tab_idle           (gold_idle)
  );

  rsy_dd_fetch_table_gate gate (
    .clk                (clk),
    .rst_n              (rst_n),
    .job_start          (job_start),
    .job_run            (job_run),
    .job_go             (job_go),
    .job_invalid        (job_invalid),
    .job_table          (job_table),
    .job_table_base     (job_table_base),
    .job_c              (job_c),
    .job_next_table     (job_next_table),
    .job_next_table_base(job_next_table_base),
    .job_next_c         (job_next_c),
    .job_next_discard   (job_next_discard),
    .job_next_wait      (job_next_wait),
    .rtn_table_valid    (rtn_table_valid),
    .rtn_table_data     (rtn_table_data),
    .rtn_table_resp     (rtn_table_resp),
    .rtn_table_last     (rtn_table_last),
    .tab_rd_valid       (tab_rd_valid),
    .tab_rd_beat        (tab_rd_beat),
    .tab_rd_half        (tab_rd_half),
    .tab_rd_last        (tab_rd_last),
    .tab_rd_ready       (gate_rd_ready),
    .tab_rd_data        (gate_rd_data),
    .tab_take           (tab_take),
    .tab_req_valid      (gate_req_valid),
    .tab_req_addr       (gate_req_addr),
    .tab_req_len        (gate_req_len),
    .tab_error          (gate_error),
    .tab_error_next     (gate_error_next),
    .tab_run_idle       (gate_run_idle),
    .tab_idle           (gate_idle)
  );

  // the check starts in reset
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;
  always @(*) if (init_q) assume (!rst_n);

  // The order list's storage is not reset, so both copies start with the same contents in it.
  // Every word is compared, because the head word is read on a last beat even with the list
  // empty.
  genvar word;
  generate
    for (word = 0; word < 8; word = word + 1) begin : g_order
      always @(*) begin
        if (init_q) assume (gold.u_order.mem[word] == gate.u_order.mem[word]);
        assert (gold.u_order.mem[word] == gate.u_order.mem[word]);
      end
    end
  endgenerate

  // The buffer macros are free models here. A macro's read data depends only on its contents
  // at power-up and on its earlier port values, so it is taken as the same in both copies, and
  // the ports are checked below.
  genvar column;
  generate
    for (column = 0; column < MACROS; column = column + 1) begin : g_column
      always @(*) begin
        assume (gold.g_ram[column].u_ram.rdata == gate.g_ram[column].u_ram.rdata);
        assert (gold.g_ram[column].u_ram.en == gate.g_ram[column].u_ram.en);
        assert (gold.g_ram[column].u_ram.we == gate.g_ram[column].u_ram.we);
        assert (gold.g_ram[column].u_ram.addr == gate.g_ram[column].u_ram.addr);
        assert (gold.g_ram[column].u_ram.wdata == gate.g_ram[column].u_ram.wdata);
      end
    end
  endgenerate

  // in reset and in the first cycle after its release
  reg fresh_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fresh_q <= 1'b1;
    else fresh_q <= 1'b0;
  end

  // arm_q is read only together with job_next_table, which needs a held descriptor
  always @(*) if (fresh_q) assert (!job_next_table);

  // state
  always @(*) begin
    if (!fresh_q) assert (gold.arm_q == gate.arm_q);
    assert (gold.start_q == gate.start_q);
    assert (gold.start2_q == gate.start2_q);
    assert (gold.cfg_q == gate.cfg_q);
    assert (gold.total_q == gate.total_q);
    assert (gold.base_up_q == gate.base_up_q);
    assert (gold.run_half_q == gate.run_half_q);
    assert (gold.early_q == gate.early_q);
    assert (gold.req_valid_q == gate.req_valid_q);
    assert (gold.req_half_q == gate.req_half_q);
    assert (gold.sel_half_q == gate.sel_half_q);
    assert (gold.run_len_q == gate.run_len_q);
    assert (gold.run_beat_q == gate.run_beat_q);
    assert (gold.run_more_q == gate.run_more_q);
    assert (gold.run_fits_q == gate.run_fits_q);
    assert (gold.u_order.wr_ptr_q == gate.u_order.wr_ptr_q);
    assert (gold.u_order.rd_ptr_q == gate.u_order.rd_ptr_q);
    assert (gold.g_half[0].issued_q == gate.g_half[0].issued_q);
    assert (gold.g_half[0].written_q == gate.g_half[0].written_q);
    assert (gold.g_half[0].released_q == gate.g_half[0].released_q);
    assert (gold.g_half[0].outstanding_q == gate.g_half[0].outstanding_q);
    assert (gold.g_half[0].drop_q == gate.g_half[0].drop_q);
    assert (gold.g_half[0].bad_q == gate.g_half[0].bad_q);
    assert (gold.g_half[1].issued_q == gate.g_half[1].issued_q);
    assert (gold.g_half[1].written_q == gate.g_half[1].written_q);
    assert (gold.g_half[1].released_q == gate.g_half[1].released_q);
    assert (gold.g_half[1].outstanding_q == gate.g_half[1].outstanding_q);
    assert (gold.g_half[1].drop_q == gate.g_half[1].drop_q);
    assert (gold.g_half[1].bad_q == gate.g_half[1].bad_q);
  end

  // outputs
  always @(*) begin
    assert (gold_rd_ready == gate_rd_ready);
    assert (gold_rd_data == gate_rd_data);
    assert (gold_req_valid == gate_req_valid);
    assert (gold_req_addr == gate_req_addr);
    assert (gold_req_len == gate_req_len);
    assert (gold_error == gate_error);
    assert (gold_error_next == gate_error_next);
    assert (gold_run_idle == gate_run_idle);
    assert (gold_idle == gate_idle);
  end
endmodule

`include "rsy_dd_params.vh"

// Two copies of the table buffer see the same inputs, but for tab_rd_last, which the second
// copy takes from a free input whenever tab_rd_valid is low.
module m46_table (
  input wire clk,
  input wire rst_n,
  input wire job_start,
  input wire job_run,
  input wire job_go,
  input wire job_invalid,
  input wire job_table,
  input wire [RSY_DD_AXI_AW-1:0] job_table_base,
  input wire [3:0] job_c,
  input wire job_next_table,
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
  input wire idle_last,
  input wire tab_take
);
  localparam AW = RSY_DD_AXI_AW;
  localparam BW = RSY_DD_BURST_W;
  localparam SLICE_W = RSY_DD_R * RSY_DD_OFFSET_W;
  localparam MACROS = RSY_DD_AXI_DW / 256;

  wire other_last = tab_rd_valid ? tab_rd_last : idle_last;

  // outputs of each copy
  wire actual_rd_ready;
  wire [SLICE_W-1:0] actual_rd_data;
  wire actual_req_valid;
  wire [AW-1:0] actual_req_addr;
  wire [BW:0] actual_req_len;
  wire actual_error;
  wire actual_error_next;
  wire actual_run_idle;
  wire actual_idle;

  wire other_rd_ready;
  wire [SLICE_W-1:0] other_rd_data;
  wire other_req_valid;
  wire [AW-1:0] other_req_addr;
  wire [BW:0] other_req_len;
  wire other_error;
  wire other_error_next;
  wire other_run_idle;
  wire other_idle;

  rsy_dd_fetch_table actual (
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
    .tab_rd_ready       (actual_rd_ready),
    .tab_rd_data        (actual_rd_data),
    .tab_take           (tab_take),
    .tab_req_valid      (actual_req_valid),
    .tab_req_addr       (actual_req_addr),
    .tab_req_len        (actual_req_len),
    .tab_error          (actual_error),
    .tab_error_next     (actual_error_next),
    .tab_run_idle       (actual_run_idle),
    .tab_idle           (actual_idle)
  );

  rsy_dd_fetch_table other (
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
    .tab_rd_last        (other_last),
    .tab_rd_ready       (other_rd_ready),
    .tab_rd_data        (other_rd_data),
    .tab_take           (tab_take),
    .tab_req_valid      (other_req_valid),
    .tab_req_addr       (other_req_addr),
    .tab_req_len        (other_req_len),
    .tab_error          (other_error),
    .tab_error_next     (other_error_next),
    .tab_run_idle       (other_run_idle),
    .tab_idle           (other_idle)
  );

  // the check starts in reset
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;
  always @(*) if (init_q) assume (!rst_n);

  // The burst order list has no reset. Both copies stand for the same buffer, so they start
  // with the same contents.
  genvar entry;
  generate
    for (entry = 0; entry < 8; entry = entry + 1) begin : g_order
      always @(*) begin
        if (init_q) assume (actual.u_order.mem[entry] == other.u_order.mem[entry]);
        assert (actual.u_order.mem[entry] == other.u_order.mem[entry]);
      end
    end
  endgenerate

  // every other register
  wire control_same = (actual.start_q == other.start_q) &&
      (actual.start2_q == other.start2_q) && (actual.cfg_q == other.cfg_q) &&
      (actual.total_q == other.total_q) && (actual.base_up_q == other.base_up_q) &&
      (actual.run_half_q == other.run_half_q) && (actual.early_q == other.early_q) &&
      (actual.arm_q == other.arm_q) && (actual.req_valid_q == other.req_valid_q) &&
      (actual.req_half_q == other.req_half_q) && (actual.sel_half_q == other.sel_half_q) &&
      (actual.run_len_q == other.run_len_q) && (actual.run_beat_q == other.run_beat_q) &&
      (actual.run_more_q == other.run_more_q) && (actual.run_fits_q == other.run_fits_q) &&
      (actual.u_order.wr_ptr_q == other.u_order.wr_ptr_q) &&
      (actual.u_order.rd_ptr_q == other.u_order.rd_ptr_q);
  wire counters_same =
      (actual.g_half[0].issued_q == other.g_half[0].issued_q) &&
      (actual.g_half[0].written_q == other.g_half[0].written_q) &&
      (actual.g_half[0].released_q == other.g_half[0].released_q) &&
      (actual.g_half[0].outstanding_q == other.g_half[0].outstanding_q) &&
      (actual.g_half[0].drop_q == other.g_half[0].drop_q) &&
      (actual.g_half[0].bad_q == other.g_half[0].bad_q) &&
      (actual.g_half[1].issued_q == other.g_half[1].issued_q) &&
      (actual.g_half[1].written_q == other.g_half[1].written_q) &&
      (actual.g_half[1].released_q == other.g_half[1].released_q) &&
      (actual.g_half[1].outstanding_q == other.g_half[1].outstanding_q) &&
      (actual.g_half[1].drop_q == other.g_half[1].drop_q) &&
      (actual.g_half[1].bad_q == other.g_half[1].bad_q);

  always @(*) begin
    assert (control_same);
    assert (counters_same);
  end

  // The buffer RAM has no reset and feeds only tab_rd_data. Its ports and the half select
  // are compared instead of the read data, because equal port sequences give equal reads.
  generate
    for (entry = 0; entry < MACROS; entry = entry + 1) begin : g_ram
      always @(*) begin
        assert (actual.g_ram[entry].u_ram.en == other.g_ram[entry].u_ram.en);
        assert (actual.g_ram[entry].u_ram.we == other.g_ram[entry].u_ram.we);
        assert (actual.g_ram[entry].u_ram.addr == other.g_ram[entry].u_ram.addr);
      end
    end
  endgenerate

  // outputs
  always @(*) begin
    assert (actual_rd_ready == other_rd_ready);
    assert (actual_req_valid == other_req_valid);
    assert (actual_req_addr == other_req_addr);
    assert (actual_req_len == other_req_len);
    assert (actual_error == other_error);
    assert (actual_error_next == other_error_next);
    assert (actual_run_idle == other_run_idle);
    assert (actual_idle == other_idle);
  end
endmodule

module rsy_dd_order_top_chk #(
  parameter int ROW_IDS = 64,
  parameter int IDLE_LIMIT = 64
) (
  input logic clk,
  input logic rst_n,
  input logic axi_arvalid,
  input logic axi_arready,
  input logic [6:0] axi_arid,
  input logic axi_rvalid,
  input logic axi_rready,
  input logic [6:0] axi_rid,
  input logic axi_rlast,
  input logic axi_awvalid,
  input logic axi_awready,
  input logic axi_wvalid,
  input logic axi_wready,
  input logic axi_bvalid,
  input logic axi_bready,
  input logic job_start,
  input logic job_active,
  input logic job_invalid,
  input logic job_stop,
  input logic tree_out_valid,
  input logic out_tree_ready,
  input logic out_record_offer,
  input logic out_done
);
  logic running_q;
  logic record_q;
  logic ar_hold_q;
  int rows_q;
  int reads_q;
  int writes_q;
  int idle_q;

  logic row_ar;
  logic row_ar_first;
  logic quiet;

  assign row_ar = axi_arvalid && int'(axi_arid) < ROW_IDS;
  assign row_ar_first = row_ar && !ar_hold_q;

  // nothing moves and nothing is owed by the memory: the engine alone must act
  assign quiet = job_active && !record_q && reads_q == 0 && writes_q == 0 &&
      !axi_arvalid && !axi_awvalid && !axi_wvalid && !axi_rvalid && !axi_bvalid &&
      !(tree_out_valid && out_tree_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      record_q <= 1'b0;
      ar_hold_q <= 1'b0;
      rows_q <= 0;
      reads_q <= 0;
      writes_q <= 0;
      idle_q <= 0;
    end else begin
      if (job_start) begin
        running_q <= 1'b1;
      end else if (out_done) begin
        running_q <= 1'b0;
      end
      if (out_record_offer) begin
        record_q <= 1'b1;
      end else if (out_done) begin
        record_q <= 1'b0;
      end
      ar_hold_q <= axi_arvalid && !axi_arready;
      rows_q <= rows_q + int'(row_ar && axi_arready) -
          int'(axi_rvalid && axi_rready && axi_rlast && int'(axi_rid) < ROW_IDS);
      reads_q <= reads_q + int'(axi_arvalid && axi_arready) -
          int'(axi_rvalid && axi_rready && axi_rlast);
      writes_q <= writes_q + int'(axi_awvalid && axi_awready) - int'(axi_bvalid && axi_bready);
      idle_q <= quiet ? idle_q + 1 : 0;
    end
  end

  // 2: a job starts only after the previous record's B
  a_order_start :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !running_q);

  // 2: no row read from a record's first AW offer through its B, and every row read
  // of the job has returned when the record is offered
  a_order_row_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_ar_first |-> running_q && !record_q && !out_record_offer && !job_invalid);

  a_order_record_reads :
  assert property (@(posedge clk) disable iff (!rst_n) out_record_offer |-> rows_q == 0);

  // 4: a running job never waits on itself longer than the limit
  a_order_progress :
  assert property (@(posedge clk) disable iff (!rst_n) idle_q < IDLE_LIMIT);
endmodule

bind rsy_dd_top rsy_dd_order_top_chk #(
  .ROW_IDS   (RSY_DD_RD_TAGS),
  .IDLE_LIMIT(64)
) u_order_chk (
  .clk             (clk),
  .rst_n           (rst_sync_n),
  .axi_arvalid     (axi_arvalid),
  .axi_arready     (axi_arready),
  .axi_arid        (axi_arid),
  .axi_rvalid      (axi_rvalid),
  .axi_rready      (axi_rready),
  .axi_rid         (axi_rid),
  .axi_rlast       (axi_rlast),
  .axi_awvalid     (axi_awvalid),
  .axi_awready     (axi_awready),
  .axi_wvalid      (axi_wvalid),
  .axi_wready      (axi_wready),
  .axi_bvalid      (axi_bvalid),
  .axi_bready      (axi_bready),
  .job_start       (job_start),
  .job_active      (job_active),
  .job_invalid     (job_invalid),
  .job_stop        (job_stop),
  .tree_out_valid  (tree_out_valid),
  .out_tree_ready  (out_tree_ready),
  .out_record_offer(out_record_offer),
  .out_done        (out_done)
);

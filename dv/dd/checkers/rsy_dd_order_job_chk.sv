module rsy_dd_order_job_chk (
  input logic clk,
  input logic rst_n,
  input logic job_start,
  input logic job_active,
  input logic out_done,
  input logic fetch_rows_idle
);
  logic running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (job_start) begin
      running_q <= 1'b1;
    end else if (out_done && job_active) begin
      running_q <= 1'b0;
    end
  end

  // 2: a job starts only after the previous record's B, with no row read left
  a_order_job_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_start |-> !running_q && $past(fetch_rows_idle));

  a_order_job_active :
  assert property (@(posedge clk) disable iff (!rst_n) job_active == (running_q || job_start));
endmodule

module rsy_dd_order_fetch_chk #(
  parameter int ROW_IDS = 64
) (
  input logic clk,
  input logic rst_n,
  input logic axi_arvalid,
  input logic axi_arready,
  input logic [6:0] axi_arid,
  input logic job_active,
  input logic job_stop,
  input logic fetch_rows_idle
);
  logic hold_q;
  logic run_q;
  logic row_ar;

  assign row_ar = axi_arvalid && int'(axi_arid) < ROW_IDS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      run_q  <= 1'b0;
    end else begin
      hold_q <= row_ar && !axi_arready;
      run_q  <= job_active && !job_stop;
    end
  end

  // 2: a row read is taken only in a cycle of a running job that has not stopped,
  // and holds the rows busy while it waits
  a_order_row_taken :
  assert property (@(posedge clk) disable iff (!rst_n) row_ar && !hold_q |-> run_q);

  a_order_row_busy :
  assert property (@(posedge clk) disable iff (!rst_n) row_ar |-> !fetch_rows_idle);
endmodule

bind rsy_dd_job rsy_dd_order_job_chk u_order_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .job_start      (job_start),
  .job_active     (job_active),
  .out_done       (out_done),
  .fetch_rows_idle(fetch_rows_idle)
);

bind rsy_dd_fetch rsy_dd_order_fetch_chk #(
  .ROW_IDS(RSY_DD_RD_TAGS)
) u_order_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .axi_arvalid    (axi_arvalid),
  .axi_arready    (axi_arready),
  .axi_arid       (axi_arid),
  .job_active     (job_active),
  .job_stop       (job_stop),
  .fetch_rows_idle(fetch_rows_idle)
);

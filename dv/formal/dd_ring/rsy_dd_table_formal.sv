module rsy_dd_table_formal (
  input logic clk,
  input logic job_start,
  input logic job_run,
  input logic job_go,
  input logic job_invalid,
  input logic job_table,
  input logic [39:0] job_table_base,
  input logic [3:0] job_c,
  input logic job_next_table,
  input logic [39:0] job_next_table_base,
  input logic [3:0] job_next_c,
  input logic job_next_discard,
  input logic job_next_wait,
  input logic beat_valid,
  input logic [1:0] beat_resp,
  input logic beat_last,
  input logic rd_valid,
  input logic [5:0] rd_beat,
  input logic rd_half,
  input logic rd_last,
  input logic take
);
  localparam int BEATS = 16;

  logic init_q = 1'b1;
  logic rst_n;

  logic rd_ready;
  logic [127:0] rd_data;
  logic req_valid;
  logic [39:0] req_addr;
  logic [4:0] req_len;
  logic error;
  logic error_next;
  logic run_idle;
  logic idle;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  rsy_dd_fetch_table u_table (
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
    .rtn_table_valid    (beat_valid),
    .rtn_table_data     (256'd0),
    .rtn_table_resp     (beat_resp),
    .rtn_table_last     (beat_last),
    .tab_rd_valid       (rd_valid),
    .tab_rd_beat        (rd_beat),
    .tab_rd_half        (rd_half),
    .tab_rd_last        (rd_last),
    .tab_rd_ready       (rd_ready),
    .tab_rd_data        (rd_data),
    .tab_take           (take),
    .tab_req_valid      (req_valid),
    .tab_req_addr       (req_addr),
    .tab_req_len        (req_len),
    .tab_error          (error),
    .tab_error_next     (error_next),
    .tab_run_idle       (run_idle),
    .tab_idle           (idle)
  );

  // table bursts taken by the AR channel and not yet returned
  logic [3:0] open_q = '0;
  logic [39:0] base_q;
  logic [3:0] c_q;
  logic [39:0] next_base_q;
  logic [3:0] next_c_q;
  logic next_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) open_q <= '0;
    else open_q <= open_q + 4'(take) - 4'(beat_valid && beat_last);
    base_q <= job_table_base;
    c_q <= job_c;
    next_base_q <= job_next_table_base;
    next_c_q <= job_next_c;
    next_q <= rst_n && job_next_table;
  end

  always_comb begin
    assume (rst_n == !init_q);

    // job unit: fields of the running and the held descriptor are held, valid ones
    // 64-byte aligned with c in range, and a held table descriptor whose first burst was
    // read becomes the running job at the next start
    assume (job_table_base[5:0] == 6'd0 && job_next_table_base[5:0] == 6'd0);
    assume (job_c >= 4'd3 && job_c <= 4'd10 && job_next_c >= 4'd3 && job_next_c <= 4'd10);
    if (!init_q && !job_start) assume (job_table_base == base_q && job_c == c_q);
    if (next_q && job_next_table) assume (job_next_table_base == next_base_q && job_next_c == next_c_q);
    if (job_start && u_table.early_q) begin
      assume (job_table && job_table_base == next_base_q && job_c == next_c_q);
    end
    if (job_go) assume (job_run);

    // AR channel takes only an offered request, and the memory returns only bursts it took
    if (take) assume (req_valid);
    if (beat_valid) assume (open_q != 4'd0);
  end

  // no table burst leaves its 512-byte block
  always_comb begin
    if (rst_n) begin
      if (u_table.req_valid_q) begin
        assert (req_len != 5'd0 && req_addr[4:0] == 5'd0);
        assert (6'(req_addr[8:5]) + 6'(req_len) <= 6'(BEATS));
      end
    end
  end

  // reachability: a running job's burst after the held one's, cut at the block's end
  always_comb begin
    if (rst_n) begin
      cover (req_valid && req_addr[8:5] == 4'd14 && req_len == 5'd2);
      cover (req_valid && u_table.req_half_q == u_table.run_half_q && req_addr[8:5] == 4'd0 &&
             u_table.g_half[0].issued_q != 7'd0 && u_table.g_half[1].issued_q != 7'd0);
    end
  end
endmodule

module rsy_dd_fetch_table (
  clk,
  rst_n,
  job_start,
  job_run,
  job_go,
  job_invalid,
  job_table,
  job_table_base,
  job_c,
  job_next_table,
  job_next_table_base,
  job_next_c,
  job_next_discard,
  job_next_wait,
  rtn_table_valid,
  rtn_table_data,
  rtn_table_resp,
  rtn_table_last,
  tab_rd_valid,
  tab_rd_beat,
  tab_rd_half,
  tab_rd_last,
  tab_rd_ready,
  tab_rd_data,
  tab_take,
  tab_req_valid,
  tab_req_addr,
  tab_req_len,
  tab_error,
  tab_error_next,
  tab_run_idle,
  tab_idle
);
  `include "rsy_dd_params.vh"

  localparam R = RSY_DD_R;
  localparam AW = RSY_DD_AXI_AW;
  localparam DW = RSY_DD_AXI_DW;
  localparam BW = RSY_DD_BURST_W;
  localparam QW = RSY_DD_CROW_W - RSY_DD_LOG2R;
  localparam CNT_W = QW;
  localparam BEAT_SHIFT = RSY_DD_LOG2_BEAT_S16 + 1;
  localparam ENTRY_SHIFT = BEAT_SHIFT - 1;
  localparam BA_W = AW - BEAT_SHIFT;
  localparam SLICE_W = R * RSY_DD_OFFSET_W;

  // two halves of 32 beats: the running job's table and the held job's first burst
  localparam HALF_W = 5;
  localparam HALF_BEATS = 32;
  localparam MACRO_W = 256;
  localparam MACROS = DW / MACRO_W;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire job_run;
  input wire job_go;
  input wire job_invalid;
  input wire job_table;
  // tables are 64-byte aligned, and both error responses have bit 1 set
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AW-1:0] job_table_base;
  input wire [3:0] job_c;
  input wire job_next_table;
  input wire [AW-1:0] job_next_table_base;
  input wire [3:0] job_next_c;
  input wire job_next_discard;
  input wire job_next_wait;
  input wire rtn_table_valid;
  input wire [DW-1:0] rtn_table_data;
  input wire [1:0] rtn_table_resp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rtn_table_last;
  input wire tab_rd_valid;
  input wire [QW-2:0] tab_rd_beat;
  input wire tab_rd_half;
  input wire tab_rd_last;
  output wire tab_rd_ready;
  output wire [SLICE_W-1:0] tab_rd_data;
  input wire tab_take;
  output wire tab_req_valid;
  output reg [AW-1:0] tab_req_addr;
  output reg [BW:0] tab_req_len;
  output reg tab_error;
  output wire tab_error_next;
  output wire tab_run_idle;
  output wire tab_idle;

  reg start_q;
  reg start2_q;
  reg cfg_q;
  reg [CNT_W-1:0] total_q;
  reg [BA_W-CNT_W-1:0] base_up_q;
  reg run_half_q;
  reg early_q;
  reg arm_q;
  reg req_valid_q;
  reg req_half_q;
  reg sel_half_q;

  // per half: beats issued, written and released, bursts outstanding, drop and error
  wire [2*CNT_W-1:0] issued_all;
  wire [2*CNT_W-1:0] written_all;
  wire [2*CNT_W-1:0] released_all;
  wire [7:0] outstanding_all;
  wire [1:0] drop_all;
  wire [1:0] bad_all;

  wire run;
  wire held;
  wire order_ready;
  wire order_half;
  wire order_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire beat_half;
  wire beat_keep;
  wire beat_error;
  wire flip;
  wire read_fire;
  wire early_fire;
  wire run_fire;
  wire cancel;
  wire held_wait;

  wire [CNT_W-1:0] issued_run;
  wire [CNT_W-1:0] released_run;
  wire [CNT_W-1:0] written_run;
  wire [HALF_W-1:0] written_beat;

  assign run = run_half_q;
  assign held = !run_half_q;
  assign issued_run = issued_all[run*CNT_W+:CNT_W];
  assign released_run = released_all[run*CNT_W+:CNT_W];
  assign written_run = written_all[run*CNT_W+:CNT_W];
  assign written_beat = written_all[beat_half*CNT_W+:HALF_W];

  // total beats of the table, one beat holding two super-groups
  function [CNT_W-1:0] table_beats;
    input [3:0] c;
    begin
      if (c > ENTRY_SHIFT[3:0]) begin
        table_beats = {{(CNT_W - 1) {1'b0}}, 1'b1} << (c - ENTRY_SHIFT[3:0]);
      end else begin
        table_beats = {{(CNT_W - 1) {1'b0}}, 1'b1};
      end
    end
  endfunction

  // beats to the end of the table or of the 512-byte block, whichever is first
  function [BW:0] burst_len;
    input [CNT_W-1:0] left;
    input [BW-1:0] word;
    reg [BW:0] to_end;
    begin
      to_end = RSY_DD_BURST_BEATS[BW:0] - {1'b0, word};
      if (left < {{(CNT_W - BW - 1) {1'b0}}, to_end}) begin
        burst_len = left[BW:0];
      end else begin
        burst_len = to_end;
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q   <= 1'b0;
      start2_q  <= 1'b0;
      cfg_q     <= 1'b0;
      total_q   <= {CNT_W{1'b0}};
      base_up_q <= {(BA_W - CNT_W) {1'b0}};
    end else begin
      start_q  <= job_start;
      start2_q <= start_q;
      if (start_q) begin
        total_q   <= table_beats(job_c);
        base_up_q <= job_table_base[AW-1:BEAT_SHIFT+CNT_W] + 1'b1;
      end
      // the running job's reads wait until the next burst below has been worked out once
      if (job_start) begin
        cfg_q <= 1'b0;
      end else if (start2_q) begin
        cfg_q <= job_go && !job_invalid && job_table;
      end
    end
  end

  // bursts return in order, so a list of their halves routes the beats
  rsy_fifo #(
    .WIDTH(1),
    .DEPTH(8),
    .AW   (3)
  ) u_order (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (tab_take),
    .in_ready (order_ready),
    .in_data  (req_half_q),
    .out_valid(order_valid),
    .out_ready(rtn_table_valid && rtn_table_last),
    .out_data (order_half),
    .count    (order_count)
  );

  assign beat_half = order_half;
  assign beat_keep = rtn_table_valid && order_valid && !drop_all[beat_half];
  assign beat_error = beat_keep && rtn_table_resp[1];
  assign flip = job_start && early_q;

  // next burst of the held job's table: its first, once
  wire [CNT_W-1:0] next_total;
  wire [BW:0] early_len;

  assign next_total = table_beats(job_next_c);
  assign early_len = burst_len(next_total, job_next_table_base[RSY_DD_BLOCK_SHIFT-1:BEAT_SHIFT]);
  assign early_fire = !req_valid_q && order_ready && arm_q && job_next_table && !job_start &&
      !job_next_discard && !early_q && (outstanding_all[held*4+:4] == 4'd0);

  // next burst of the running job's table, with room kept for all of it, worked
  // out a cycle ahead (a burst is never requested in two cycles running)
  wire [CNT_W-1:0] run_left;
  wire [BW-1:0] run_word;
  wire [BW:0] next_len;
  wire [CNT_W:0] next_room;
  wire [CNT_W:0] next_low;
  reg [BW:0] run_len_q;
  reg [BA_W-1:0] run_beat_q;
  reg run_more_q;
  reg run_fits_q;

  assign run_left = total_q - issued_run;
  assign run_word = job_table_base[RSY_DD_BLOCK_SHIFT-1:BEAT_SHIFT] + issued_run[BW-1:0];
  assign next_len = burst_len(run_left, run_word);
  assign next_room = {1'b0, issued_run - released_run} + {{(CNT_W - BW) {1'b0}}, next_len};

  // only the low bits are added, the upper part of the base being kept ready incremented
  assign next_low = {1'b0, job_table_base[BEAT_SHIFT+:CNT_W]} + {1'b0, issued_run};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_len_q  <= {(BW + 1) {1'b0}};
      run_beat_q <= {BA_W{1'b0}};
      run_more_q <= 1'b0;
      run_fits_q <= 1'b0;
    end else begin
      run_len_q  <= next_len;
      run_beat_q <= {next_low[CNT_W] ? base_up_q : job_table_base[AW-1:BEAT_SHIFT+CNT_W],
                   next_low[CNT_W-1:0]};
      run_more_q <= (issued_run != total_q);
      run_fits_q <= (next_room <= HALF_BEATS[CNT_W:0]);
    end
  end

  assign run_fire = !req_valid_q && order_ready && !early_fire && cfg_q && job_run &&
      !bad_all[run] && run_more_q && run_fits_q;

  // a request not yet offered is withdrawn once its job stops or its descriptor is no longer
  // held, and the held one waits in the cycle in which a write may discard its descriptor
  assign cancel = req_valid_q &&
      (((req_half_q == run) && !flip && !job_go) ||
       ((req_half_q == held) && !flip && !job_next_table));
  assign held_wait = (req_half_q == held) && !flip && job_next_wait;
  assign tab_req_valid = req_valid_q && !cancel && !held_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q   <= 1'b0;
      tab_req_addr  <= {AW{1'b0}};
      tab_req_len   <= {(BW + 1) {1'b0}};
      req_half_q    <= 1'b0;
    end else begin
      if (tab_take || cancel) begin
        req_valid_q <= 1'b0;
      end else if (early_fire) begin
        req_valid_q <= 1'b1;
        tab_req_addr  <= job_next_table_base;
        tab_req_len   <= early_len;
        req_half_q    <= held;
      end else if (run_fire) begin
        req_valid_q <= 1'b1;
        tab_req_addr  <= {run_beat_q, {BEAT_SHIFT{1'b0}}};
        tab_req_len   <= run_len_q;
        req_half_q    <= run;
      end
    end
  end

  // halves and the held job's first burst
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_half_q <= 1'b0;
      early_q <= 1'b0;
      arm_q <= 1'b0;
    end else begin
      if (flip) begin
        run_half_q <= held;
      end
      if (job_start || job_next_discard) begin
        early_q <= 1'b0;
        arm_q   <= 1'b0;
      end else if (early_fire) begin
        early_q <= 1'b1;
        arm_q   <= 1'b0;
      end else if (!job_next_table) begin
        arm_q <= 1'b1;
      end
    end
  end

  // beat counters of each half
  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      reg [CNT_W-1:0] issued_q;
      reg [CNT_W-1:0] written_q;
      reg [CNT_W-1:0] released_q;
      reg [3:0] outstanding_q;
      reg drop_q;
      reg bad_q;

      wire is_run;
      wire take_here;
      wire done_here;
      wire write_here;

      assign is_run = (run_half_q == half);
      assign take_here = tab_take && (req_half_q == half);
      assign done_here = rtn_table_valid && rtn_table_last && (beat_half == half);
      assign write_here = beat_keep && (beat_half == half);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          issued_q <= {CNT_W{1'b0}};
          written_q <= {CNT_W{1'b0}};
          released_q <= {CNT_W{1'b0}};
          drop_q <= 1'b0;
          bad_q <= 1'b0;
        end else if (early_fire && !is_run) begin
          issued_q <= {{(CNT_W - BW - 1) {1'b0}}, early_len};
          written_q <= {CNT_W{1'b0}};
          released_q <= {CNT_W{1'b0}};
          drop_q <= 1'b0;
          bad_q <= 1'b0;
        end else if (job_start && !flip && is_run) begin
          issued_q <= {CNT_W{1'b0}};
          written_q <= {CNT_W{1'b0}};
          released_q <= {CNT_W{1'b0}};
          bad_q <= 1'b0;
        end else begin
          if (run_fire && is_run) begin
            issued_q <= issued_q + {{(CNT_W - BW - 1) {1'b0}}, run_len_q};
          end
          if (write_here) begin
            written_q <= written_q + 1'b1;
          end
          if (read_fire && tab_rd_last && is_run) begin
            released_q <= released_q + 1'b1;
          end
          if (beat_error && (beat_half == half)) begin
            bad_q <= 1'b1;
          end
          if (job_next_discard && !is_run) begin
            drop_q <= 1'b1;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          outstanding_q <= 4'd0;
        end else if (take_here && !done_here) begin
          outstanding_q <= outstanding_q + 1'b1;
        end else if (done_here && !take_here) begin
          outstanding_q <= outstanding_q - 1'b1;
        end
      end

      assign issued_all[half*CNT_W+:CNT_W] = issued_q;
      assign written_all[half*CNT_W+:CNT_W] = written_q;
      assign released_all[half*CNT_W+:CNT_W] = released_q;
      assign outstanding_all[half*4+:4] = outstanding_q;
      assign drop_all[half] = drop_q;
      assign bad_all[half] = bad_q;
    end
  endgenerate

  // error beats: at once for the running job, after its start for the held one
  assign tab_error_next = (beat_error && (beat_half == run) && !flip) ||
      (flip && (bad_all[held] || (beat_error && (beat_half == held))));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_error <= 1'b0;
    end else begin
      tab_error <= tab_error_next;
    end
  end

  // buffer: beat n of a half at word n mod 32, written beats win the port
  wire [5:0] ram_addr;
  wire [DW-1:0] ram_rdata;

  assign tab_rd_ready = !beat_keep && !bad_all[run] &&
      (written_run > {1'b0, tab_rd_beat});
  assign read_fire = tab_rd_valid && tab_rd_ready;
  assign ram_addr = beat_keep ? {beat_half, written_beat} :
      {run, tab_rd_beat[HALF_W-1:0]};

  genvar column;
  generate
    for (column = 0; column < MACROS; column = column + 1) begin : g_ram
      rsy_ram_sp #(
        .WIDTH(MACRO_W),
        .DEPTH(64),
        .AW   (6)
      ) u_ram (
        .clk  (clk),
        .en   (beat_keep || read_fire),
        .we   (beat_keep),
        .addr (ram_addr),
        .wdata(rtn_table_data[column*MACRO_W+:MACRO_W]),
        .rdata(ram_rdata[column*MACRO_W+:MACRO_W])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_half_q <= 1'b0;
    end else if (read_fire) begin
      sel_half_q <= tab_rd_half;
    end
  end

  assign tab_rd_data = ram_rdata[sel_half_q*SLICE_W+:SLICE_W];

  assign tab_run_idle = (outstanding_all[run*4+:4] == 4'd0) &&
      !(req_valid_q && (req_half_q == run));
  // a held table descriptor is busy until its first burst is requested, so STATUS never
  // shows idle in the cycle before that request
  assign tab_idle = (outstanding_all == 8'd0) && !req_valid_q && !(job_next_table && !early_q);

endmodule
